+incdir+rtl
rtl/lsbf_rst_buf.v
rtl/lsbf_delay.v
rtl/lsbf_cmul_parts.v
rtl/lsbf_cmul.v
rtl/lsbf_cmul_copies.v
rtl/lsbf_cordic.v
rtl/lsbf_recip.v
rtl/lsbf_ram_sp.v
rtl/lsbf_ram_1r1w.v
rtl/lsbf_cordic_replay.v
rtl/lsbf_solver_gain.v
rtl/lsbf_solver_engine.v
rtl/lsbf_solver_setup.v
rtl/lsbf_solver_qr.v
rtl/lsbf_solver_scale.v
rtl/lsbf_solver_final.v
rtl/lsbf_solver_beam_seq.v
rtl/lsbf_solver_arb.v
rtl/lsbf_solver_lane.v
rtl/lsbf_solver_divide.v
rtl/lsbf_solver_solve.v
rtl/lsbf_solver.v
rtl/lsbf_timebase.v
rtl/lsbf_ingest_lane.v
rtl/lsbf_ingest.v
rtl/lsbf_coef_bank.v
rtl/lsbf_csa_tree.v
rtl/lsbf_combiner.v
rtl/lsbf_nco.v
rtl/lsbf_rotator.v
rtl/lsbf_beam_out.v
rtl/lsbf_tx_input.v
rtl/lsbf_tx_rotator.v
rtl/lsbf_tx_element.v
rtl/lsbf_spreader.v
rtl/lsbf_corr_mac.v
rtl/lsbf_corr_beam.v
rtl/lsbf_corr_elem.v
rtl/lsbf_corr_snap.v
rtl/lsbf_corr_lane.v
rtl/lsbf_corr_taps.v
rtl/lsbf_correlator.v
rtl/lsbf_train_manual.v
rtl/lsbf_coef_gen_mul.v
rtl/lsbf_coef_gen_geom.v
rtl/lsbf_lagrange.v
rtl/lsbf_coef_gen_txg.v
rtl/lsbf_coef_gen_scale.v
rtl/lsbf_coef_gen_req.v
rtl/lsbf_coef_gen_chan.v
rtl/lsbf_coef_gen.v
rtl/lsbf_geo_mul.v
rtl/lsbf_geo_mul_share.v
rtl/lsbf_geo_round.v
rtl/lsbf_nav_input.v
rtl/lsbf_geo_extrap.v
rtl/lsbf_geo_range.v
rtl/lsbf_geo_beam.v
rtl/lsbf_geometry.v
rtl/lsbf_ho_decide.v
rtl/lsbf_ho_window.v
rtl/lsbf_ho_roles.v
rtl/lsbf_ho_progress.v
rtl/lsbf_ho_resteer.v
rtl/lsbf_handover.v
rtl/lsbf_trk_mul.v
rtl/lsbf_tracker.v
rtl/lsbf_sequencer.v
rtl/lsbf_beam_state.v
rtl/lsbf_axil_slave.v
rtl/lsbf_regs_glb.v
rtl/lsbf_regs_beam.v
rtl/lsbf_regs_elem.v
rtl/lsbf_regs_coef.v
rtl/lsbf_irq.v
rtl/lsbf_regs_adapt.v
rtl/lsbf_regs_nav.v
rtl/lsbf_regs_ho.v
rtl/lsbf_regs.v
rtl/lsbf_top.v
