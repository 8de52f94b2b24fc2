// Landshut-BF top level

`include "lsbf_defs.vh"
`include "lsbf_regmap.vh"

module lsbf_top #(
    parameter N_ELEM = 16,
    parameter N_BEAM = 4,
    parameter N_TAP  = 3,
    parameter N_MAST = 64
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           frame_sync,
    input  wire [             N_ELEM-1:0] s_elem_tvalid,
    input  wire [`LSBF_CPLX_W*N_ELEM-1:0] s_elem_tdata,
    // Transmit and navigation inputs wait for their units
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             N_BEAM-1:0] s_tx_tvalid,
    output wire [             N_BEAM-1:0] s_tx_tready,
    input  wire [`LSBF_CPLX_W*N_BEAM-1:0] s_tx_tdata,
    input  wire                           s_nav_tvalid,
    output wire                           s_nav_tready,
    input  wire [        `LSBF_NAV_W-1:0] s_nav_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `LSBF_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                    2:0] s_axil_awprot,
    input  wire                           s_axil_awvalid,
    output wire                           s_axil_awready,
    input  wire [       `LSBF_DATA_W-1:0] s_axil_wdata,
    input  wire [                    3:0] s_axil_wstrb,
    input  wire                           s_axil_wvalid,
    output wire                           s_axil_wready,
    output wire [                    1:0] s_axil_bresp,
    output wire                           s_axil_bvalid,
    input  wire                           s_axil_bready,
    input  wire [       `LSBF_ADDR_W-1:0] s_axil_araddr,
    input  wire [                    2:0] s_axil_arprot,
    input  wire                           s_axil_arvalid,
    output wire                           s_axil_arready,
    output wire [       `LSBF_DATA_W-1:0] s_axil_rdata,
    output wire [                    1:0] s_axil_rresp,
    output wire                           s_axil_rvalid,
    input  wire                           s_axil_rready,
    output wire [             N_BEAM-1:0] m_beam_tvalid,
    output wire [`LSBF_CPLX_W*N_BEAM-1:0] m_beam_tdata,
    output wire [  `LSBF_TS_W*N_BEAM-1:0] m_beam_tuser,
    output wire [ `LSBF_TID_W*N_BEAM-1:0] m_beam_tid,
    output wire [             N_ELEM-1:0] m_elem_tvalid,
    output wire [`LSBF_CPLX_W*N_ELEM-1:0] m_elem_tdata,
    output wire                           irq
);

  localparam SRC_N = 3;

  // Time base
  // The epochs and the manual timer's copy wait for the units that stamp with them
  wire [`LSBF_TS_W-1:0] now_seq;
  wire epoch_seq;
  wire [`LSBF_TS_W-1:0] now_ho;
  wire epoch_ho;
  wire epoch_trk;
  wire epoch_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LSBF_TS_W-1:0] now_man;
  wire epoch_man;
  wire epoch_geo;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`LSBF_TS_W-1:0] now_trk;
  wire [`LSBF_TS_W-1:0] now_reg;
  wire [`LSBF_TS_W-1:0] now_geo;
  wire [`LSBF_TS_W-1:0] now_ing;
  wire load_pending;
  wire load_done;
  wire load_soon;
  wire [`LSBF_TS_W-1:0] load_delta;
  wire [N_BEAM-1:0] iv_known;
  wire [`LSBF_TS_W*N_BEAM-1:0] iv_before;
  wire [`LSBF_TS_W*N_BEAM-1:0] iv_last;
  wire [`LSBF_TS_W*N_BEAM-1:0] iv_after;
  wire [N_BEAM-1:0] apply_hit;
  wire frame_boundary;
  wire [`LSBF_TS_W-1:0] frame_last;
  wire [`LSBF_TS_W-1:0] frame_next;
  wire [`LSBF_FRAME_LEN_W-1:0] cfg_frame_len;
  wire [`LSBF_TS_W-1:0] cfg_load_value;
  wire load_arm;

  // Soft resets and global control
  wire rx_rst;
  wire tx_rst;
  wire ctl_rst;
  wire ctl_rst_start;
  wire ctrl_tx_en;
  wire ctrl_auto;
  wire treq_auto;
  wire cnt_clr;

  // Register bus
  wire reg_req;
  wire reg_we;
  wire [`LSBF_ADDR_W-1:0] reg_addr;
  wire [`LSBF_DATA_W-1:0] reg_wdata;
  wire [3:0] reg_wstrb;
  wire reg_ack;
  wire [`LSBF_DATA_W-1:0] reg_rdata;
  wire reg_err;

  // Ingest settings and results
  wire [N_ELEM-1:0] elem_en;
  wire [`LSBF_CPLX_W*N_ELEM-1:0] cfg_dc;
  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_i;
  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_gain_q;
  wire [`LSBF_SKEW_W*N_ELEM-1:0] cfg_skew;
  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_i;
  wire [`LSBF_GAIN_W*N_ELEM-1:0] cfg_txcal_q;
  wire [`LSBF_CNT_W*N_ELEM-1:0] fs_cnt;
  wire [`LSBF_CNT_W*N_ELEM-1:0] sat_cnt;
  wire [`LSBF_CNT_W*N_ELEM-1:0] miss_cnt;
  wire ingest_sat_event;
  wire [N_ELEM-1:0] x_valid;
  wire [`LSBF_CPLX_W*N_ELEM-1:0] x_data;
  wire x_any;
  wire [`LSBF_TS_W-1:0] x_ts;

  // Beam settings
  wire [8*N_BEAM-1:0] mast_idx;
  wire [N_BEAM-1:0] tx_conj;
  wire [N_BEAM-1:0] beam_auto;
  wire [2*N_BEAM-1:0] train_slot;
  wire [`LSBF_CNT_W*N_BEAM-1:0] out_sat_cnt;
  wire out_sat_event;

  // Coefficient bank access
  wire coef_wr_en;
  wire coef_wr_bank;
  wire [1:0] coef_wr_beam;
  wire [4:0] coef_wr_elem;
  wire [2:0] coef_wr_tap;
  wire coef_wr_q;
  wire [`LSBF_COEF_W-1:0] coef_wr_data;
  wire [2:0] coef_wr_strb;
  wire shift_wr_en;
  wire shift_wr_bank;
  wire [1:0] shift_wr_beam;
  wire [`LSBF_SHIFT_W-1:0] shift_wr_data;
  wire coef_rd_en;
  wire coef_rd_bank;
  wire [1:0] coef_rd_beam;
  wire [4:0] coef_rd_elem;
  wire [2:0] coef_rd_tap;
  wire coef_rd_q;
  wire coef_rd_valid;
  wire [`LSBF_COEF_W-1:0] coef_rd_data;
  wire [10*N_BEAM-1:0] shift_regs;
  wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] comb_coef;
  wire [`LSBF_SHIFT_W*N_BEAM-1:0] comb_shift;

  // Combiner, NCOs and rotator
  wire [`LSBF_ROT_IN_CPLX_W*N_BEAM-1:0] z_data;
  wire z_valid;
  wire [`LSBF_TS_W-1:0] z_ts;
  wire [N_BEAM-1:0] z_sat;
  wire [`LSBF_SINCOS_W*N_BEAM-1:0] rx_cos;
  wire [`LSBF_SINCOS_W*N_BEAM-1:0] rx_sin;
  wire [`LSBF_FREQ_W*N_BEAM-1:0] nco_freq;
  wire [`LSBF_RATE_W*N_BEAM-1:0] nco_rate;
  wire [`LSBF_PHASE_W*N_BEAM-1:0] nco_phase;
  wire r_valid;
  wire [`LSBF_TS_W-1:0] r_ts;
  wire [`LSBF_CPLX_W*N_BEAM-1:0] r_data;
  wire [N_BEAM-1:0] r_sat;

  // Shared beam state
  wire [N_BEAM-1:0] master_sel;
  wire [2*N_BEAM-1:0] shadow_state;
  wire [`LSBF_MAP_W-1:0] beam_map;
  wire sw_ctrl_we;
  wire [3:0] sw_ready;
  wire [3:0] sw_discard;
  wire sw_ctrl_err;
  wire swap_done;

  // Sequencer
  wire [SRC_N-1:0] req_valid;
  wire [SRC_N-1:0] req_ready;
  wire [SRC_N-1:0] req_epoch;
  wire [SRC_N*`LSBF_KIND_W-1:0] req_kind;
  wire [SRC_N*2-1:0] req_beam;
  wire [SRC_N-1:0] req_imm;
  wire [SRC_N*`LSBF_TS_W-1:0] req_ts;
  wire [SRC_N*`LSBF_DATA_W-1:0] req_arg0;
  wire [SRC_N*`LSBF_DATA_W-1:0] req_arg1;
  wire sw_req_valid;
  wire [`LSBF_KIND_W-1:0] sw_req_kind;
  wire [1:0] sw_req_beam;
  wire sw_req_imm;
  wire [`LSBF_TS_W-1:0] sw_req_ts;
  wire sw_req_epoch;
  wire ho_req_epoch;
  wire [`LSBF_DATA_W-1:0] sw_req_arg0;
  wire [`LSBF_DATA_W-1:0] sw_req_arg1;
  wire rsp_valid;
  wire [1:0] rsp_src;
  wire rsp_refused;
  wire [`LSBF_REASON_W-1:0] rsp_reason;
  wire [`LSBF_TS_W-1:0] rsp_now;
  wire [`LSBF_TS_W-1:0] rsp_ts;
  wire [N_BEAM-1:0] swap_queued;
  wire [N_BEAM-1:0] swap_cancel;
  wire ctl_free;
  wire [N_BEAM-1:0] apply_swap;
  wire [N_BEAM-1:0] apply_nco;
  wire [`LSBF_FREQ_W*N_BEAM-1:0] apply_freq;
  wire [`LSBF_RATE_W*N_BEAM-1:0] apply_rate;
  wire apply_map;
  wire [`LSBF_MAP_W-1:0] apply_map_word;
  wire [`LSBF_QUEUE_CNT_W-1:0] queue_count;
  wire ev_late;
  wire ev_full;
  wire ev_swap_refused;
  wire ev_invalid;
  wire ev_cancel;
  wire [`LSBF_QUEUE_CNT_W-1:0] cancel_num;
  wire [`LSBF_TS_W-1:0] late_ts;
  wire [17:0] late_info;
  wire [`LSBF_IRQ_W-1:0] hw_events;

  // Unit register windows
  localparam NW = `LSBF_N_WIN;
  wire [NW-1:0] win_req;
  wire win_we;
  wire [`LSBF_ADDR_W-1:0] win_addr;
  wire [`LSBF_DATA_W-1:0] win_wdata;
  wire [`LSBF_DATA_W-1:0] win_wmask;
  wire [NW-1:0] win_ack;
  wire [`LSBF_DATA_W*NW-1:0] win_rdata;
  wire [NW-1:0] win_err;

  // Adaptive loop settings
  wire [`LSBF_SPACING_W-1:0] cfg_train_spacing;
  wire [`LSBF_LOAD_W-1:0] cfg_load;
  wire [`LSBF_QTH_W-1:0] cfg_q_thresh;
  wire [`LSBF_PEAK_TH_W-1:0] cfg_peak_thresh;
  wire [`LSBF_TX_LEVEL_W-1:0] cfg_tx_level;
  wire [`LSBF_FS_REF_W-1:0] cfg_fs_ref;
  wire [32*N_BEAM-1:0] cfg_train_offset;
  wire [`LSBF_TRAIN_LEN_W*N_BEAM-1:0] cfg_train_len;
  wire [`LSBF_LAG_W*N_BEAM-1:0] cfg_train_lag;
  wire [N_BEAM-1:0] cfg_train_lag_set;
  wire [`LSBF_STRIDE_W*N_BEAM-1:0] cfg_train_stride;
  wire [N_BEAM-1:0] cfg_train_en;
  wire [N_BEAM-1:0] cfg_steer_only;
  wire [`LSBF_DIR_W*N_BEAM-1:0] cfg_dir_u;
  wire [`LSBF_DIR_W*N_BEAM-1:0] cfg_dir_v;
  wire [`LSBF_CARRIER_W*N_BEAM-1:0] cfg_carrier;
  wire [N_BEAM-1:0] resteer_sw;
  wire [`LSBF_POS_W*N_ELEM-1:0] cfg_pos_x;
  wire [`LSBF_POS_W*N_ELEM-1:0] cfg_pos_y;

  // Adaptive loop results
  wire [`LSBF_LAG_W*N_BEAM-1:0] track_lag;
  wire [`LSBF_LAG_W*N_BEAM-1:0] peak_lag;
  wire [N_BEAM-1:0] peak_detect;
  wire [N_BEAM-1:0] train_busy;
  wire [`LSBF_EXP_W*N_BEAM-1:0] h_exp;
  wire [`LSBF_EXP_W*N_BEAM-1:0] w_exp;
  wire [`LSBF_FREQ_W*N_BEAM-1:0] resid_freq;
  wire [`LSBF_PHI_W*N_BEAM-1:0] phi_meas1;
  wire [`LSBF_PHI_W*N_BEAM-1:0] phi_meas2;
  wire [`LSBF_PHASE_W*N_BEAM-1:0] theta_ref;
  wire reg_h_rd_en;
  wire [1:0] reg_h_rd_beam;
  wire [4:0] reg_h_rd_elem;
  wire [`LSBF_MANT_CPLX_W-1:0] reg_h_rd_data;
  wire reg_w_rd_en;
  wire [1:0] reg_w_rd_beam;
  wire [4:0] reg_w_rd_elem;
  wire [`LSBF_MANT_CPLX_W-1:0] reg_w_rd_data;
  wire sol_h_rd_en;
  wire [1:0] sol_h_rd_beam;
  wire [4:0] sol_h_rd_elem;
  wire [`LSBF_MANT_CPLX_W-1:0] sol_h_rd_data;
  wire sol_valid;
  wire [1:0] sol_beam;
  wire sol_fallback;
  wire sol_weak;
  wire ev_weak;
  wire ev_fallback;
  wire [`LSBF_EREF_W*N_BEAM-1:0] e_ref;
  wire [`LSBF_SNAPE_W*N_BEAM-1:0] snap_energy;
  wire res_valid;
  wire [1:0] res_beam;
  wire meas_valid;
  wire [1:0] meas_beam;
  wire snap_rd_en;
  wire [1:0] snap_rd_beam;
  wire [`LSBF_SNAP_IDX_W-1:0] snap_rd_row;
  wire [`LSBF_CPLX_W*N_ELEM-1:0] snap_rd_data;
  wire ev_train_skip;
  wire ev_slot_conflict;

  // Training requests
  wire treq_valid;
  wire treq_ready;
  wire [1:0] treq_beam;
  wire [`LSBF_TS_W-1:0] treq_start;
  wire [`LSBF_TRAIN_SLOT_W-1:0] treq_slot;
  wire treq_lag_set;
  wire [`LSBF_LAG_W-1:0] treq_lag;
  wire man_treq_valid;
  wire [1:0] man_treq_beam;
  wire [`LSBF_TS_W-1:0] man_treq_start;
  wire [`LSBF_TRAIN_SLOT_W-1:0] man_treq_slot;
  wire man_treq_lag_set;
  wire [`LSBF_LAG_W-1:0] man_treq_lag;

  // Coefficient generator
  wire gen_wr_en;
  wire [1:0] gen_wr_beam;
  wire gen_wr_bank;
  wire [`LSBF_FIELD_W-1:0] gen_wr_field;
  wire [4:0] gen_wr_elem;
  wire [2:0] gen_wr_tap;
  wire [`LSBF_COEF_CPLX_W-1:0] gen_wr_data;
  wire [N_BEAM-1:0] gen_ready;
  wire [N_BEAM-1:0] gen_busy;
  wire [N_BEAM-1:0] gen_claim;
  wire [N_BEAM-1:0] shadow_hold;
  wire [N_BEAM-1:0] gen_hold;
  wire gen_h_rd_en;
  wire [1:0] gen_h_rd_beam;
  wire [4:0] gen_h_rd_elem;
  wire [`LSBF_MANT_CPLX_W-1:0] gen_h_rd_data;
  wire gen_w_rd_en;
  wire [1:0] gen_w_rd_beam;
  wire [4:0] gen_w_rd_elem;
  wire [`LSBF_MANT_CPLX_W-1:0] gen_w_rd_data;
  wire lag_wr_en;
  wire [1:0] lag_wr_beam;
  wire [4:0] lag_wr_elem;
  wire [2:0] lag_wr_tap;
  wire [`LSBF_LTAP_W-1:0] lag_wr_data;
  wire ev_weights_ready;
  wire [`LSBF_DIR_W*N_BEAM-1:0] gen_dir_u;
  wire [`LSBF_DIR_W*N_BEAM-1:0] gen_dir_v;
  wire [`LSBF_CARRIER_W*N_BEAM-1:0] gen_carrier;
  wire [N_BEAM-1:0] resteer_req;

  // Navigation, geometry, handover and tracking
  wire [31:0] cfg_coast_age;
  wire [31:0] cfg_max_age;
  wire [31:0] cfg_sample_rate;
  wire [7:0] cfg_mast_start;
  wire mast_load;
  wire [7:0] mast_load_index;
  wire [`LSBF_MAST_IDX_W*N_BEAM-1:0] beam_mast;
  wire [N_BEAM-1:0] beam_mast_valid;
  wire [`LSBF_MAST_IDX_W*N_BEAM-1:0] ho_beam_mast;
  wire [N_BEAM-1:0] ho_beam_mast_valid;
  wire [N_BEAM-1:0] steer_geo;
  wire geo_valid;
  wire [N_BEAM-1:0] geo_beam_ok;
  wire [`LSBF_DIR_W*N_BEAM-1:0] geo_u;
  wire [`LSBF_DIR_W*N_BEAM-1:0] geo_v;
  wire [`LSBF_CARRIER_W*N_BEAM-1:0] geo_carrier;
  wire [`LSBF_TRAIN_SLOT_W*N_BEAM-1:0] geo_slot;
  wire [`LSBF_RANGE_W*N_BEAM-1:0] geo_range;
  wire [`LSBF_RANGE_W*N_BEAM-1:0] geo_delay;
  wire [`LSBF_FREQ_W*N_BEAM-1:0] geo_doppler;
  wire [`LSBF_RATE_W*N_BEAM-1:0] geo_rate;
  wire [31:0] geo_pos;
  wire [31:0] geo_vel;
  wire [`LSBF_TS_W-1:0] geo_ts;
  wire [7:0] geo_mast_cur;
  wire geo_stale;
  wire geo_alarm;
  wire geo_held;
  wire ev_nav_reject;
  wire ev_nav_stale;
  wire ev_nav_alarm;
  wire [`LSBF_HO_CNT_W-1:0] cfg_train_interval;
  wire [`LSBF_HO_CNT_W-1:0] cfg_defer_limit;
  wire [`LSBF_HO_STEP_W-1:0] cfg_resteer_step;
  wire [`LSBF_HO_MARGIN_W-1:0] cfg_margin;
  wire [N_BEAM-1:0] cfg_trk_en;
  wire [`LSBF_TRK_ACQ_SHIFT_W-1:0] cfg_acq_shift;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_kp;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_ki;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_kr;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_load_offset;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_acq_thresh;
  wire [`LSBF_TRK_GAIN_W-1:0] cfg_exit_thresh;
  wire ho_init;
  wire trk_restart;
  wire init_allowed;
  wire init_busy;
  wire [`LSBF_DATA_W-1:0] ho_status;
  wire [15:0] ho_beam_status;
  wire [`LSBF_TRK_MODE_W*N_BEAM-1:0] trk_mode;
  wire ho_treq_valid;
  wire [1:0] ho_treq_beam;
  wire [`LSBF_TS_W-1:0] ho_treq_start;
  wire [`LSBF_TRAIN_SLOT_W-1:0] ho_treq_slot;
  wire ho_treq_lag_set;
  wire [`LSBF_LAG_W-1:0] ho_treq_lag;
  wire [N_BEAM-1:0] ho_resteer_req;
  wire [N_BEAM-1:0] ho_discard;
  wire ev_ho_defer;
  wire ev_ho_done;
  wire ev_defer_alarm;
  wire ev_vel_alarm;
  wire ev_ho_train_skip;
  wire ev_ho_slot_conflict;

  // Transmit path
  wire [1:0] shift_wr_tx_strb;
  wire [`LSBF_TXG_W-1:0] shift_wr_txg_data;
  wire [2*`LSBF_TXG_W*N_BEAM-1:0] txg_regs;
  wire [`LSBF_COEF_CPLX_W*N_BEAM*N_ELEM*N_TAP-1:0] tx_coef;
  wire [`LSBF_TXG_W*N_BEAM-1:0] tx_gain;
  wire ev_tx_underflow;

  // Collect what the transmit path and the adaptive loop will use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_later = ^{phi_meas2, geo_beam_ok, geo_stale};
  /* verilator lint_on UNUSEDSIGNAL */

  // Take training requests from the scheduler in automatic mode
  assign treq_valid = treq_auto ? ho_treq_valid : man_treq_valid;
  assign treq_beam = treq_auto ? ho_treq_beam : man_treq_beam;
  assign treq_start = treq_auto ? ho_treq_start : man_treq_start;
  assign treq_slot = treq_auto ? ho_treq_slot : man_treq_slot;
  assign treq_lag_set = treq_auto ? ho_treq_lag_set : man_treq_lag_set;
  assign treq_lag = treq_auto ? ho_treq_lag : man_treq_lag;
  assign resteer_req = resteer_sw | ho_resteer_req;

  // Pick each beam's mast and steering source
  genvar pick;
  generate
    for (pick = 0; pick < N_BEAM; pick = pick + 1) begin : g_pick
      wire auto_mast = ctrl_auto && ho_beam_mast_valid[pick];
      localparam MW = `LSBF_MAST_IDX_W;
      localparam DW = `LSBF_DIR_W;
      localparam CW = `LSBF_CARRIER_W;

      assign beam_mast[pick*MW+:MW] = auto_mast ? ho_beam_mast[pick*MW+:MW] : mast_idx[pick*MW+:MW];
      assign beam_mast_valid[pick] = !ctrl_auto || ho_beam_mast_valid[pick];
      assign steer_geo[pick] = beam_auto[pick] || auto_mast;
      assign gen_dir_u[pick*DW+:DW] = steer_geo[pick] ? geo_u[pick*DW+:DW] : cfg_dir_u[pick*DW+:DW];
      assign gen_dir_v[pick*DW+:DW] = steer_geo[pick] ? geo_v[pick*DW+:DW] : cfg_dir_v[pick*DW+:DW];
      assign gen_carrier[pick*CW+:CW] = steer_geo[pick] ? geo_carrier[pick*CW+:CW] :
          cfg_carrier[pick*CW+:CW];
    end
  endgenerate

  // Hold a shadow for the generator from the start of a run to its ready mark
  assign shadow_hold = gen_busy | gen_claim;

  // Gather interrupt events
  assign hw_events = {
    swap_done,  // SWAP_DONE
    ev_vel_alarm,  // VEL_ALARM
    ev_defer_alarm,  // DEFER_ALARM
    ev_weights_ready,  // WEIGHTS_READY
    ev_ho_done,  // HO_DONE
    ev_nav_reject,  // NAV_REJECT
    ev_ho_defer,  // HO_DEFER
    ev_nav_alarm,  // NAV_ALARM
    ev_nav_stale,  // NAV_STALE
    ev_fallback,  // FALLBACK
    ev_weak,  // WEAK_TRAIN
    ev_slot_conflict | ev_ho_slot_conflict,  // SLOT_CONFLICT
    ev_train_skip | ev_ho_train_skip,  // TRAIN_SKIP
    ev_tx_underflow,  // TX_UNDERFLOW
    ingest_sat_event | out_sat_event,  // RX_SAT
    load_done,  // TS_LOADED
    ev_invalid,  // CMD_INVALID
    ev_swap_refused,  // SWAP_REFUSED
    ev_cancel,  // CANCEL
    ev_full,  // QFULL
    ev_late  // LATE
  };

  // Route command sources: software now, scheduler and tracker later
  assign req_valid[`LSBF_SRC_SW] = sw_req_valid;
  assign req_kind[`LSBF_SRC_SW*`LSBF_KIND_W+:`LSBF_KIND_W] = sw_req_kind;
  assign req_beam[`LSBF_SRC_SW*2+:2] = sw_req_beam;
  assign req_imm[`LSBF_SRC_SW] = sw_req_imm;
  assign req_ts[`LSBF_SRC_SW*`LSBF_TS_W+:`LSBF_TS_W] = sw_req_ts;
  assign req_arg0[`LSBF_SRC_SW*`LSBF_DATA_W+:`LSBF_DATA_W] = sw_req_arg0;
  assign req_arg1[`LSBF_SRC_SW*`LSBF_DATA_W+:`LSBF_DATA_W] = sw_req_arg1;

  // Software and scheduler commands carry the epoch they were planned in
  assign req_epoch[`LSBF_SRC_SW] = sw_req_epoch;
  assign req_epoch[`LSBF_SRC_HO] = ho_req_epoch;

  // Give each unit a reset buffer cell of its own. The reset port's net then
  // carries one known load per unit instead of the first reset buffers of
  // every unit, which synthesis of the top level cannot see while the units
  // are built apart.
  wire rst_n_timebase;
  wire rst_n_axil;
  wire rst_n_regs;
  wire rst_n_regs_adapt;
  wire rst_n_sequencer;
  wire rst_n_beam_state;
  wire rst_n_ingest;
  wire rst_n_coef_bank;
  wire rst_n_combiner;
  wire rst_n_rotator;
  wire rst_n_beam_out;
  wire rst_n_spreader;
  wire rst_n_train_manual;
  wire rst_n_correlator;
  wire rst_n_coef_gen;
  wire rst_n_regs_nav;
  wire rst_n_geometry;
  wire rst_n_regs_ho;
  wire rst_n_handover;
  wire rst_n_tracker;
  wire rst_n_solver;

  lsbf_rst_buf u_rst_timebase (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_timebase)
  );

  lsbf_rst_buf u_rst_axil (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_axil)
  );

  lsbf_rst_buf u_rst_regs (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_regs)
  );

  lsbf_rst_buf u_rst_regs_adapt (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_regs_adapt)
  );

  lsbf_rst_buf u_rst_sequencer (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sequencer)
  );

  lsbf_rst_buf u_rst_beam_state (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_beam_state)
  );

  lsbf_rst_buf u_rst_ingest (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_ingest)
  );

  lsbf_rst_buf u_rst_coef_bank (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_coef_bank)
  );

  lsbf_rst_buf u_rst_combiner (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_combiner)
  );

  lsbf_rst_buf u_rst_rotator (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_rotator)
  );

  lsbf_rst_buf u_rst_beam_out (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_beam_out)
  );

  lsbf_rst_buf u_rst_spreader (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_spreader)
  );

  lsbf_rst_buf u_rst_train_manual (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_train_manual)
  );

  lsbf_rst_buf u_rst_correlator (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_correlator)
  );

  lsbf_rst_buf u_rst_coef_gen (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_coef_gen)
  );

  lsbf_rst_buf u_rst_regs_nav (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_regs_nav)
  );

  lsbf_rst_buf u_rst_geometry (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_geometry)
  );

  lsbf_rst_buf u_rst_regs_ho (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_regs_ho)
  );

  lsbf_rst_buf u_rst_handover (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_handover)
  );

  lsbf_rst_buf u_rst_tracker (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_tracker)
  );

  lsbf_rst_buf u_rst_solver (
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_solver)
  );

  lsbf_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n_timebase),
      .frame_sync    (frame_sync),
      .cfg_frame_len (cfg_frame_len),
      .cfg_load_value(cfg_load_value),
      .load_arm      (load_arm),
      .now_seq       (now_seq),
      .epoch_seq     (epoch_seq),
      .now_ho        (now_ho),
      .epoch_ho      (epoch_ho),
      .now_trk       (now_trk),
      .epoch_trk     (epoch_trk),
      .now_reg       (now_reg),
      .epoch_reg     (epoch_reg),
      .now_man       (now_man),
      .epoch_man     (epoch_man),
      .now_geo       (now_geo),
      .epoch_geo     (epoch_geo),
      .now_ing       (now_ing),
      .load_pending  (load_pending),
      .load_done     (load_done),
      .load_soon     (load_soon),
      .load_delta    (load_delta),
      .frame_boundary(frame_boundary),
      .frame_last    (frame_last),
      .frame_next    (frame_next)
  );

  lsbf_axil_slave u_axil (
      .clk           (clk),
      .rst_n         (rst_n_axil),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_req       (reg_req),
      .reg_we        (reg_we),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_wstrb     (reg_wstrb),
      .reg_ack       (reg_ack),
      .reg_rdata     (reg_rdata),
      .reg_err       (reg_err)
  );

  lsbf_regs #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP),
      .N_MAST(N_MAST)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n_regs),
      .reg_req          (reg_req),
      .reg_we           (reg_we),
      .reg_addr         (reg_addr),
      .reg_wdata        (reg_wdata),
      .reg_wstrb        (reg_wstrb),
      .reg_ack          (reg_ack),
      .reg_rdata        (reg_rdata),
      .reg_err          (reg_err),
      .now_reg          (now_reg),
      .epoch_reg        (epoch_reg),
      .frame_next       (frame_next),
      .load_done        (load_done),
      .cfg_frame_len    (cfg_frame_len),
      .cfg_load_value   (cfg_load_value),
      .load_arm         (load_arm),
      .rx_rst           (rx_rst),
      .tx_rst           (tx_rst),
      .ctl_rst          (ctl_rst),
      .ctl_rst_start    (ctl_rst_start),
      .ctrl_tx_en       (ctrl_tx_en),
      .ctrl_auto        (ctrl_auto),
      .treq_auto        (treq_auto),
      .elem_en          (elem_en),
      .cfg_dc           (cfg_dc),
      .cfg_gain_i       (cfg_gain_i),
      .cfg_gain_q       (cfg_gain_q),
      .cfg_skew         (cfg_skew),
      .cfg_txcal_i      (cfg_txcal_i),
      .cfg_txcal_q      (cfg_txcal_q),
      .cnt_clr          (cnt_clr),
      .fs_cnt           (fs_cnt),
      .sat_cnt          (sat_cnt),
      .miss_cnt         (miss_cnt),
      .mast_idx         (mast_idx),
      .tx_conj          (tx_conj),
      .beam_auto        (beam_auto),
      .train_slot       (train_slot),
      .out_sat_cnt      (out_sat_cnt),
      .nco_freq         (nco_freq),
      .nco_rate         (nco_rate),
      .nco_phase        (nco_phase),
      .coef_wr_en       (coef_wr_en),
      .coef_wr_bank     (coef_wr_bank),
      .coef_wr_beam     (coef_wr_beam),
      .coef_wr_elem     (coef_wr_elem),
      .coef_wr_tap      (coef_wr_tap),
      .coef_wr_q        (coef_wr_q),
      .coef_wr_data     (coef_wr_data),
      .coef_wr_strb     (coef_wr_strb),
      .shift_wr_en      (shift_wr_en),
      .shift_wr_bank    (shift_wr_bank),
      .shift_wr_beam    (shift_wr_beam),
      .shift_wr_data    (shift_wr_data),
      .shift_wr_tx_strb (shift_wr_tx_strb),
      .shift_wr_txg_data(shift_wr_txg_data),
      .txg_regs         (txg_regs),
      .gen_hold         (shadow_hold),
      .coef_rd_en       (coef_rd_en),
      .coef_rd_bank     (coef_rd_bank),
      .coef_rd_beam     (coef_rd_beam),
      .coef_rd_elem     (coef_rd_elem),
      .coef_rd_tap      (coef_rd_tap),
      .coef_rd_q        (coef_rd_q),
      .coef_rd_valid    (coef_rd_valid),
      .coef_rd_data     (coef_rd_data),
      .shift_regs       (shift_regs),
      .master_sel       (master_sel),
      .shadow_state     (shadow_state),
      .beam_map         (beam_map),
      .sw_ctrl_we       (sw_ctrl_we),
      .sw_ready         (sw_ready),
      .sw_discard       (sw_discard),
      .sw_ctrl_err      (sw_ctrl_err),
      .sw_req_valid     (sw_req_valid),
      .sw_req_ready     (req_ready[`LSBF_SRC_SW]),
      .sw_req_kind      (sw_req_kind),
      .sw_req_beam      (sw_req_beam),
      .sw_req_imm       (sw_req_imm),
      .sw_req_ts        (sw_req_ts),
      .sw_req_epoch     (sw_req_epoch),
      .sw_req_arg0      (sw_req_arg0),
      .sw_req_arg1      (sw_req_arg1),
      .rsp_valid        (rsp_valid),
      .rsp_src          (rsp_src),
      .rsp_refused      (rsp_refused),
      .rsp_reason       (rsp_reason),
      .rsp_now          (rsp_now),
      .rsp_ts           (rsp_ts),
      .queue_count      (queue_count),
      .late_ts          (late_ts),
      .late_info        (late_info),
      .ev_cancel        (ev_cancel),
      .cancel_num       (cancel_num),
      .hw_events        (hw_events),
      .irq              (irq),
      .win_req          (win_req),
      .win_we           (win_we),
      .win_addr         (win_addr),
      .win_wdata        (win_wdata),
      .win_wmask        (win_wmask),
      .win_ack          (win_ack),
      .win_rdata        (win_rdata),
      .win_err          (win_err)
  );

  lsbf_regs_adapt #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM)
  ) u_regs_adapt (
      .clk              (clk),
      .rst_n            (rst_n_regs_adapt),
      .win_req          (win_req[`LSBF_WIN_ADP]),
      .win_we           (win_we),
      .win_addr         (win_addr),
      .win_wdata        (win_wdata),
      .win_wmask        (win_wmask),
      .win_ack          (win_ack[`LSBF_WIN_ADP]),
      .win_rdata        (win_rdata[`LSBF_WIN_ADP*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .win_err          (win_err[`LSBF_WIN_ADP]),
      .cfg_train_spacing(cfg_train_spacing),
      .cfg_load         (cfg_load),
      .cfg_q_thresh     (cfg_q_thresh),
      .cfg_peak_thresh  (cfg_peak_thresh),
      .cfg_tx_level     (cfg_tx_level),
      .cfg_fs_ref       (cfg_fs_ref),
      .cfg_train_offset (cfg_train_offset),
      .cfg_train_len    (cfg_train_len),
      .cfg_train_lag    (cfg_train_lag),
      .cfg_train_lag_set(cfg_train_lag_set),
      .cfg_train_stride (cfg_train_stride),
      .cfg_train_en     (cfg_train_en),
      .cfg_steer_only   (cfg_steer_only),
      .cfg_dir_u        (cfg_dir_u),
      .cfg_dir_v        (cfg_dir_v),
      .cfg_carrier      (cfg_carrier),
      .resteer_sw       (resteer_sw),
      .cfg_pos_x        (cfg_pos_x),
      .cfg_pos_y        (cfg_pos_y),
      .track_lag        (track_lag),
      .peak_lag         (peak_lag),
      .peak_detect      (peak_detect),
      .train_busy       (train_busy),
      .h_exp            (h_exp),
      .w_exp            (w_exp),
      .resid_freq       (resid_freq),
      .phi_meas1        (phi_meas1),
      .phi_meas2        (phi_meas2),
      .theta_ref        (theta_ref),
      .reg_h_rd_en      (reg_h_rd_en),
      .reg_h_rd_beam    (reg_h_rd_beam),
      .reg_h_rd_elem    (reg_h_rd_elem),
      .reg_h_rd_data    (reg_h_rd_data),
      .reg_w_rd_en      (reg_w_rd_en),
      .reg_w_rd_beam    (reg_w_rd_beam),
      .reg_w_rd_elem    (reg_w_rd_elem),
      .reg_w_rd_data    (reg_w_rd_data),
      .sol_valid        (sol_valid),
      .sol_beam         (sol_beam),
      .sol_fallback     (sol_fallback),
      .sol_weak         (sol_weak)
  );

  lsbf_sequencer #(
      .N_BEAM(N_BEAM)
  ) u_sequencer (
      .clk            (clk),
      .rst_n          (rst_n_sequencer),
      .ctl_rst        (ctl_rst),
      .ctl_rst_start  (ctl_rst_start),
      .now_seq        (now_seq),
      .epoch_seq      (epoch_seq),
      .frame_sync     (frame_sync),
      .load_arm       (load_arm),
      .load_pending   (load_pending),
      .load_done      (load_done),
      .req_valid      (req_valid),
      .req_epoch      (req_epoch),
      .req_ready      (req_ready),
      .req_kind       (req_kind),
      .req_beam       (req_beam),
      .req_imm        (req_imm),
      .req_ts         (req_ts),
      .req_arg0       (req_arg0),
      .req_arg1       (req_arg1),
      .rsp_valid      (rsp_valid),
      .rsp_src        (rsp_src),
      .rsp_refused    (rsp_refused),
      .rsp_reason     (rsp_reason),
      .rsp_now        (rsp_now),
      .rsp_ts         (rsp_ts),
      .shadow_state   (shadow_state),
      .iv_known       (iv_known),
      .iv_before      (iv_before),
      .iv_last        (iv_last),
      .iv_after       (iv_after),
      .swap_queued    (swap_queued),
      .swap_cancel    (swap_cancel),
      .ctl_free       (ctl_free),
      .apply_swap     (apply_swap),
      .apply_nco      (apply_nco),
      .apply_hit      (apply_hit),
      .apply_freq     (apply_freq),
      .apply_rate     (apply_rate),
      .apply_map      (apply_map),
      .apply_map_word (apply_map_word),
      .queue_count    (queue_count),
      .ev_late        (ev_late),
      .ev_full        (ev_full),
      .ev_swap_refused(ev_swap_refused),
      .ev_invalid     (ev_invalid),
      .ev_cancel      (ev_cancel),
      .cancel_num     (cancel_num),
      .late_ts        (late_ts),
      .late_info      (late_info)
  );

  lsbf_beam_state #(
      .N_BEAM(N_BEAM)
  ) u_beam_state (
      .clk           (clk),
      .rst_n         (rst_n_beam_state),
      .ctl_free      (ctl_free),
      .sw_ctrl_we    (sw_ctrl_we),
      .sw_ready      (sw_ready),
      .sw_discard    (sw_discard),
      .sw_ctrl_err   (sw_ctrl_err),
      .gen_ready     (gen_ready),
      .gen_hold      (shadow_hold),
      .ho_discard    (ho_discard),
      .swap_queued   (swap_queued),
      .swap_cancel   (swap_cancel),
      .apply_swap    (apply_swap),
      .apply_map     (apply_map),
      .apply_map_word(apply_map_word),
      .master_sel    (master_sel),
      .shadow_state  (shadow_state),
      .beam_map      (beam_map),
      .swap_done     (swap_done)
  );

  lsbf_ingest #(
      .N_ELEM(N_ELEM)
  ) u_ingest (
      .clk          (clk),
      .rst_n        (rst_n_ingest),
      .rx_rst       (rx_rst),
      .s_elem_tvalid(s_elem_tvalid),
      .s_elem_tdata (s_elem_tdata),
      .ts_now       (now_ing),
      .elem_en      (elem_en),
      .cfg_dc       (cfg_dc),
      .cfg_gain_i   (cfg_gain_i),
      .cfg_gain_q   (cfg_gain_q),
      .cfg_skew     (cfg_skew),
      .cnt_clr      (cnt_clr),
      .x_valid      (x_valid),
      .x_data       (x_data),
      .x_any        (x_any),
      .x_ts         (x_ts),
      .fs_cnt       (fs_cnt),
      .sat_cnt      (sat_cnt),
      .miss_cnt     (miss_cnt),
      .sat_event    (ingest_sat_event)
  );

  lsbf_coef_bank #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_coef_bank (
      .clk              (clk),
      .rst_n            (rst_n_coef_bank),
      .wr_en            (coef_wr_en),
      .wr_bank          (coef_wr_bank),
      .wr_beam          (coef_wr_beam),
      .wr_elem          (coef_wr_elem),
      .wr_tap           (coef_wr_tap),
      .wr_q             (coef_wr_q),
      .wr_data          (coef_wr_data),
      .wr_strb          (coef_wr_strb),
      .shift_wr_en      (shift_wr_en),
      .shift_wr_bank    (shift_wr_bank),
      .shift_wr_beam    (shift_wr_beam),
      .shift_wr_data    (shift_wr_data),
      .shift_wr_tx_strb (shift_wr_tx_strb),
      .shift_wr_txg_data(shift_wr_txg_data),
      .gen_wr_en        (gen_wr_en),
      .gen_wr_beam      (gen_wr_beam),
      .gen_wr_bank      (gen_wr_bank),
      .gen_wr_field     (gen_wr_field),
      .gen_wr_elem      (gen_wr_elem),
      .gen_wr_tap       (gen_wr_tap),
      .gen_wr_data      (gen_wr_data),
      .rd_en            (coef_rd_en),
      .rd_bank          (coef_rd_bank),
      .rd_beam          (coef_rd_beam),
      .rd_elem          (coef_rd_elem),
      .rd_tap           (coef_rd_tap),
      .rd_q             (coef_rd_q),
      .rd_valid         (coef_rd_valid),
      .rd_data          (coef_rd_data),
      .shift_regs       (shift_regs),
      .txg_regs         (txg_regs),
      .master_sel       (master_sel),
      .comb_coef        (comb_coef),
      .comb_shift       (comb_shift),
      .tx_coef          (tx_coef),
      .tx_gain          (tx_gain)
  );

  lsbf_combiner #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_combiner (
      .clk    (clk),
      .rst_n  (rst_n_combiner),
      .rx_rst (rx_rst),
      .x_data (x_data),
      .x_any  (x_any),
      .x_ts   (x_ts),
      .coef   (comb_coef),
      .shift  (comb_shift),
      .z_data (z_data),
      .z_valid(z_valid),
      .z_ts   (z_ts),
      .z_sat  (z_sat)
  );

  genvar beam;
  generate
    for (beam = 0; beam < N_BEAM; beam = beam + 1) begin : g_nco
      lsbf_nco u_nco (
          .clk      (clk),
          .rst_n    (rst_n),
          .load     (apply_nco[beam]),
          .load_freq(apply_freq[beam*`LSBF_FREQ_W+:`LSBF_FREQ_W]),
          .load_rate(apply_rate[beam*`LSBF_RATE_W+:`LSBF_RATE_W]),
          .rx_cos   (rx_cos[beam*`LSBF_SINCOS_W+:`LSBF_SINCOS_W]),
          .rx_sin   (rx_sin[beam*`LSBF_SINCOS_W+:`LSBF_SINCOS_W]),
          .freq_now (nco_freq[beam*`LSBF_FREQ_W+:`LSBF_FREQ_W]),
          .rate_now (nco_rate[beam*`LSBF_RATE_W+:`LSBF_RATE_W]),
          .phase_now(nco_phase[beam*`LSBF_PHASE_W+:`LSBF_PHASE_W])
      );
    end
  endgenerate

  lsbf_rotator #(
      .N_BEAM(N_BEAM)
  ) u_rotator (
      .clk      (clk),
      .rst_n    (rst_n_rotator),
      .rx_rst   (rx_rst),
      .in_valid (z_valid),
      .in_ts    (z_ts),
      .in_data  (z_data),
      .in_sat   (z_sat),
      .in_cos   (rx_cos),
      .in_sin   (rx_sin),
      .out_valid(r_valid),
      .out_ts   (r_ts),
      .out_data (r_data),
      .out_sat  (r_sat)
  );

  lsbf_beam_out #(
      .N_BEAM(N_BEAM)
  ) u_beam_out (
      .clk          (clk),
      .rst_n        (rst_n_beam_out),
      .rx_rst       (rx_rst),
      .in_valid     (r_valid),
      .in_ts        (r_ts),
      .in_data      (r_data),
      .in_sat       (r_sat),
      .beam_map     (beam_map),
      .mast_idx     (beam_mast),
      .cnt_clr      (cnt_clr),
      .m_beam_tvalid(m_beam_tvalid),
      .m_beam_tdata (m_beam_tdata),
      .m_beam_tuser (m_beam_tuser),
      .m_beam_tid   (m_beam_tid),
      .sat_cnt      (out_sat_cnt),
      .sat_event    (out_sat_event)
  );

  lsbf_spreader #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_spreader (
      .clk            (clk),
      .rst_n          (rst_n_spreader),
      .tx_rst         (tx_rst),
      .tx_en          (ctrl_tx_en),
      .s_tx_tvalid    (s_tx_tvalid),
      .s_tx_tready    (s_tx_tready),
      .s_tx_tdata     (s_tx_tdata),
      .beam_map       (beam_map),
      .tx_conj        (tx_conj),
      .nco_cos        (rx_cos),
      .nco_sin        (rx_sin),
      .tx_coef        (tx_coef),
      .tx_gain        (tx_gain),
      .cfg_txcal_i    (cfg_txcal_i),
      .cfg_txcal_q    (cfg_txcal_q),
      .m_elem_tvalid  (m_elem_tvalid),
      .m_elem_tdata   (m_elem_tdata),
      .ev_tx_underflow(ev_tx_underflow)
  );

  lsbf_train_manual #(
      .N_BEAM(N_BEAM)
  ) u_train_manual (
      .clk             (clk),
      .rst_n           (rst_n_train_manual),
      .ctl_rst         (ctl_rst),
      .ctrl_auto       (ctrl_auto),
      .cfg_train_en    (cfg_train_en),
      .cfg_train_offset(cfg_train_offset),
      .train_slot      (train_slot),
      .frame_boundary  (frame_boundary),
      .frame_last      (frame_last),
      .treq_valid      (man_treq_valid),
      .treq_ready      (treq_ready && !treq_auto),
      .treq_beam       (man_treq_beam),
      .treq_start      (man_treq_start),
      .treq_slot       (man_treq_slot),
      .treq_lag_set    (man_treq_lag_set),
      .treq_lag        (man_treq_lag)
  );

  lsbf_correlator #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_correlator (
      .clk              (clk),
      .rst_n            (rst_n_correlator),
      .load_pending     (load_pending),
      .load_soon        (load_soon),
      .load_done        (load_done),
      .apply_hit        (apply_hit),
      .ctl_rst          (ctl_rst),
      .treq_valid       (treq_valid),
      .treq_ready       (treq_ready),
      .treq_beam        (treq_beam),
      .treq_start       (treq_start),
      .treq_slot        (treq_slot),
      .treq_lag_set     (treq_lag_set),
      .treq_lag         (treq_lag),
      .lag_wr_en        (lag_wr_en),
      .lag_wr_beam      (lag_wr_beam),
      .lag_wr_elem      (lag_wr_elem),
      .lag_wr_tap       (lag_wr_tap),
      .lag_wr_data      (lag_wr_data),
      .cfg_train_len    (cfg_train_len),
      .cfg_train_stride (cfg_train_stride),
      .cfg_train_lag    (cfg_train_lag),
      .cfg_train_lag_set(cfg_train_lag_set),
      .cfg_train_spacing(cfg_train_spacing),
      .cfg_peak_thresh  (cfg_peak_thresh),
      .apply_swap       (apply_swap),
      .shadow_state     (shadow_state),
      .x_valid          (x_valid),
      .x_data           (x_data),
      .x_ts             (x_ts),
      .r_ts             (r_ts),
      .r_valid          (r_valid),
      .r_data           (r_data),
      .nco_phase        (nco_phase),
      .trn_win_req      (win_req[`LSBF_WIN_TRN]),
      .trn_win_we       (win_we),
      .trn_win_addr     (win_addr),
      .trn_win_wdata    (win_wdata),
      .trn_win_wmask    (win_wmask),
      .trn_win_ack      (win_ack[`LSBF_WIN_TRN]),
      .trn_win_rdata    (win_rdata[`LSBF_WIN_TRN*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .trn_win_err      (win_err[`LSBF_WIN_TRN]),
      .snp_win_req      (win_req[`LSBF_WIN_SNP]),
      .snp_win_we       (win_we),
      .snp_win_addr     (win_addr),
      .snp_win_wdata    (win_wdata),
      .snp_win_wmask    (win_wmask),
      .snp_win_ack      (win_ack[`LSBF_WIN_SNP]),
      .snp_win_rdata    (win_rdata[`LSBF_WIN_SNP*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .snp_win_err      (win_err[`LSBF_WIN_SNP]),
      .snap_rd_en       (snap_rd_en),
      .snap_rd_beam     (snap_rd_beam),
      .snap_rd_row      (snap_rd_row),
      .snap_rd_data     (snap_rd_data),
      .res_valid        (res_valid),
      .res_beam         (res_beam),
      .meas_valid       (meas_valid),
      .meas_beam        (meas_beam),
      .gen_h_rd_en      (gen_h_rd_en),
      .gen_h_rd_beam    (gen_h_rd_beam),
      .gen_h_rd_elem    (gen_h_rd_elem),
      .gen_h_rd_data    (gen_h_rd_data),
      .reg_h_rd_en      (reg_h_rd_en),
      .reg_h_rd_beam    (reg_h_rd_beam),
      .reg_h_rd_elem    (reg_h_rd_elem),
      .reg_h_rd_data    (reg_h_rd_data),
      .sol_h_rd_en      (sol_h_rd_en),
      .sol_h_rd_beam    (sol_h_rd_beam),
      .sol_h_rd_elem    (sol_h_rd_elem),
      .sol_h_rd_data    (sol_h_rd_data),
      .h_exp            (h_exp),
      .e_ref            (e_ref),
      .snap_energy      (snap_energy),
      .theta_ref        (theta_ref),
      .phi_meas1        (phi_meas1),
      .phi_meas2        (phi_meas2),
      .resid_freq       (resid_freq),
      .peak_lag         (peak_lag),
      .track_lag        (track_lag),
      .peak_detect      (peak_detect),
      .train_busy       (train_busy),
      .iv_known         (iv_known),
      .iv_before        (iv_before),
      .iv_last          (iv_last),
      .iv_after         (iv_after),
      .ev_train_skip    (ev_train_skip),
      .ev_slot_conflict (ev_slot_conflict)
  );

  lsbf_coef_gen #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM),
      .N_TAP (N_TAP)
  ) u_coef_gen (
      .clk             (clk),
      .rst_n           (rst_n_coef_gen),
      .ctl_rst         (ctl_rst),
      .sol_valid       (sol_valid),
      .sol_beam        (sol_beam),
      .sol_fallback    (sol_fallback),
      .gen_h_rd_en     (gen_h_rd_en),
      .gen_h_rd_beam   (gen_h_rd_beam),
      .gen_h_rd_elem   (gen_h_rd_elem),
      .gen_h_rd_data   (gen_h_rd_data),
      .gen_w_rd_en     (gen_w_rd_en),
      .gen_w_rd_beam   (gen_w_rd_beam),
      .gen_w_rd_elem   (gen_w_rd_elem),
      .gen_w_rd_data   (gen_w_rd_data),
      .gen_hold        (gen_hold),
      .theta_ref       (theta_ref),
      .phi_meas1       (phi_meas1),
      .dir_u           (gen_dir_u),
      .dir_v           (gen_dir_v),
      .carrier         (gen_carrier),
      .steer           (cfg_steer_only),
      .pos_x           (cfg_pos_x),
      .pos_y           (cfg_pos_y),
      .fs_ref          (cfg_fs_ref),
      .tx_level        (cfg_tx_level),
      .resteer_req     (resteer_req),
      .shadow_state    (shadow_state),
      .master_sel      (master_sel),
      .gen_wr_en       (gen_wr_en),
      .gen_wr_beam     (gen_wr_beam),
      .gen_wr_bank     (gen_wr_bank),
      .gen_wr_field    (gen_wr_field),
      .gen_wr_elem     (gen_wr_elem),
      .gen_wr_tap      (gen_wr_tap),
      .gen_wr_data     (gen_wr_data),
      .gen_ready       (gen_ready),
      .gen_busy        (gen_busy),
      .gen_claim       (gen_claim),
      .ev_weights_ready(ev_weights_ready),
      .lag_wr_en       (lag_wr_en),
      .lag_wr_beam     (lag_wr_beam),
      .lag_wr_elem     (lag_wr_elem),
      .lag_wr_tap      (lag_wr_tap),
      .lag_wr_data     (lag_wr_data)
  );

  lsbf_regs_nav #(
      .N_MAST(N_MAST)
  ) u_regs_nav (
      .clk            (clk),
      .rst_n          (rst_n_regs_nav),
      .win_req        (win_req[`LSBF_WIN_NAV]),
      .win_we         (win_we),
      .win_addr       (win_addr),
      .win_wdata      (win_wdata),
      .win_wmask      (win_wmask),
      .win_ack        (win_ack[`LSBF_WIN_NAV]),
      .win_rdata      (win_rdata[`LSBF_WIN_NAV*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .win_err        (win_err[`LSBF_WIN_NAV]),
      .cnt_clr        (cnt_clr),
      .cfg_coast_age  (cfg_coast_age),
      .cfg_max_age    (cfg_max_age),
      .cfg_sample_rate(cfg_sample_rate),
      .cfg_mast_start (cfg_mast_start),
      .mast_load      (mast_load),
      .mast_load_index(mast_load_index),
      .geo_mast_cur   (geo_mast_cur),
      .geo_stale      (geo_stale),
      .geo_alarm      (geo_alarm),
      .geo_held       (geo_held),
      .ev_nav_reject  (ev_nav_reject),
      .geo_pos        (geo_pos),
      .geo_vel        (geo_vel),
      .geo_ts         (geo_ts)
  );

  lsbf_geometry #(
      .N_BEAM(N_BEAM),
      .N_MAST(N_MAST)
  ) u_geometry (
      .clk            (clk),
      .rst_n          (rst_n_geometry),
      .ctl_rst        (ctl_rst),
      .ts_now         (now_geo),
      .s_nav_tvalid   (s_nav_tvalid),
      .s_nav_tready   (s_nav_tready),
      .s_nav_tdata    (s_nav_tdata),
      .cfg_coast_age  (cfg_coast_age),
      .cfg_max_age    (cfg_max_age),
      .cfg_sample_rate(cfg_sample_rate),
      .cfg_fs_ref     (cfg_fs_ref),
      .cfg_mast_start (cfg_mast_start),
      .mast_load      (mast_load),
      .mast_load_index(mast_load_index),
      .beam_mast      (beam_mast),
      .beam_mast_valid(beam_mast_valid),
      .win_req        (win_req[`LSBF_WIN_MST]),
      .win_we         (win_we),
      .win_addr       (win_addr),
      .win_wdata      (win_wdata),
      .win_wmask      (win_wmask),
      .win_ack        (win_ack[`LSBF_WIN_MST]),
      .win_rdata      (win_rdata[`LSBF_WIN_MST*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .win_err        (win_err[`LSBF_WIN_MST]),
      .geo_valid      (geo_valid),
      .geo_beam_ok    (geo_beam_ok),
      .geo_u          (geo_u),
      .geo_v          (geo_v),
      .geo_carrier    (geo_carrier),
      .geo_slot       (geo_slot),
      .geo_range      (geo_range),
      .geo_delay      (geo_delay),
      .geo_doppler    (geo_doppler),
      .geo_rate       (geo_rate),
      .geo_pos        (geo_pos),
      .geo_vel        (geo_vel),
      .geo_ts         (geo_ts),
      .geo_mast_cur   (geo_mast_cur),
      .geo_stale      (geo_stale),
      .geo_alarm      (geo_alarm),
      .geo_held       (geo_held),
      .ev_nav_reject  (ev_nav_reject),
      .ev_nav_stale   (ev_nav_stale),
      .ev_nav_alarm   (ev_nav_alarm)
  );

  lsbf_regs_ho #(
      .N_BEAM(N_BEAM)
  ) u_regs_ho (
      .clk               (clk),
      .rst_n             (rst_n_regs_ho),
      .win_req           (win_req[`LSBF_WIN_HO]),
      .win_we            (win_we),
      .win_addr          (win_addr),
      .win_wdata         (win_wdata),
      .win_wmask         (win_wmask),
      .win_ack           (win_ack[`LSBF_WIN_HO]),
      .win_rdata         (win_rdata[`LSBF_WIN_HO*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .win_err           (win_err[`LSBF_WIN_HO]),
      .cfg_train_interval(cfg_train_interval),
      .cfg_defer_limit   (cfg_defer_limit),
      .cfg_resteer_step  (cfg_resteer_step),
      .cfg_trk_en        (cfg_trk_en),
      .cfg_acq_shift     (cfg_acq_shift),
      .cfg_margin        (cfg_margin),
      .cfg_kp            (cfg_kp),
      .cfg_ki            (cfg_ki),
      .cfg_kr            (cfg_kr),
      .cfg_load_offset   (cfg_load_offset),
      .cfg_acq_thresh    (cfg_acq_thresh),
      .cfg_exit_thresh   (cfg_exit_thresh),
      .ho_init           (ho_init),
      .trk_restart       (trk_restart),
      .init_allowed      (init_allowed),
      .init_busy         (init_busy),
      .ho_status         (ho_status),
      .ho_beam_status    (ho_beam_status),
      .trk_mode          (trk_mode)
  );

  lsbf_handover #(
      .N_BEAM(N_BEAM),
      .N_MAST(N_MAST)
  ) u_handover (
      .clk                (clk),
      .rst_n              (rst_n_handover),
      .ctl_rst            (ctl_rst),
      .ctrl_auto          (ctrl_auto),
      .ho_init            (ho_init),
      .init_allowed       (init_allowed),
      .init_busy          (init_busy),
      .cfg_train_interval (cfg_train_interval),
      .cfg_defer_limit    (cfg_defer_limit),
      .cfg_resteer_step   (cfg_resteer_step),
      .cfg_margin         (cfg_margin),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_train_offset   (cfg_train_offset),
      .now_ho             (now_ho),
      .epoch_ho           (epoch_ho),
      .load_pending       (load_pending),
      .load_done          (load_done),
      .frame_boundary     (frame_boundary),
      .frame_last         (frame_last),
      .frame_next         (frame_next),
      .geo_valid          (geo_valid),
      .geo_u              (geo_u),
      .geo_v              (geo_v),
      .geo_range          (geo_range),
      .geo_delay          (geo_delay),
      .geo_slot           (geo_slot),
      .geo_vel            (geo_vel),
      .geo_mast_cur       (geo_mast_cur),
      .geo_alarm          (geo_alarm),
      .shadow_state       (shadow_state),
      .train_busy         (train_busy),
      .req_valid          (req_valid[`LSBF_SRC_HO]),
      .req_ready          (req_ready[`LSBF_SRC_HO]),
      .req_kind           (req_kind[`LSBF_SRC_HO*`LSBF_KIND_W+:`LSBF_KIND_W]),
      .req_beam           (req_beam[`LSBF_SRC_HO*2+:2]),
      .req_imm            (req_imm[`LSBF_SRC_HO]),
      .req_ts             (req_ts[`LSBF_SRC_HO*`LSBF_TS_W+:`LSBF_TS_W]),
      .req_epoch          (ho_req_epoch),
      .req_arg0           (req_arg0[`LSBF_SRC_HO*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .req_arg1           (req_arg1[`LSBF_SRC_HO*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .rsp_valid          (rsp_valid),
      .rsp_src            (rsp_src),
      .rsp_refused        (rsp_refused),
      .treq_valid         (ho_treq_valid),
      .treq_ready         (treq_ready && treq_auto),
      .treq_beam          (ho_treq_beam),
      .treq_start         (ho_treq_start),
      .treq_slot          (ho_treq_slot),
      .treq_lag_set       (ho_treq_lag_set),
      .treq_lag           (ho_treq_lag),
      .resteer_req        (ho_resteer_req),
      .ho_discard         (ho_discard),
      .beam_mast          (ho_beam_mast),
      .beam_mast_valid    (ho_beam_mast_valid),
      .ho_status          (ho_status),
      .ho_beam_status     (ho_beam_status),
      .ev_ho_defer        (ev_ho_defer),
      .ev_ho_done         (ev_ho_done),
      .ev_defer_alarm     (ev_defer_alarm),
      .ev_vel_alarm       (ev_vel_alarm),
      .ev_ho_train_skip   (ev_ho_train_skip),
      .ev_ho_slot_conflict(ev_ho_slot_conflict)
  );

  lsbf_tracker #(
      .N_BEAM(N_BEAM)
  ) u_tracker (
      .clk            (clk),
      .rst_n          (rst_n_tracker),
      .ctl_rst        (ctl_rst),
      .ctrl_auto      (ctrl_auto),
      .cfg_trk_en     (cfg_trk_en),
      .cfg_acq_shift  (cfg_acq_shift),
      .cfg_kp         (cfg_kp),
      .cfg_ki         (cfg_ki),
      .cfg_kr         (cfg_kr),
      .cfg_load_offset(cfg_load_offset),
      .cfg_acq_thresh (cfg_acq_thresh),
      .cfg_exit_thresh(cfg_exit_thresh),
      .trk_restart    (trk_restart),
      .ts_now         (now_trk),
      .epoch_trk      (epoch_trk),
      .load_pending   (load_pending),
      .load_soon      (load_soon),
      .load_delta     (load_delta),
      .meas_valid     (meas_valid),
      .meas_beam      (meas_beam),
      .phi_meas1      (phi_meas1),
      .resid_freq     (resid_freq),
      .peak_detect    (peak_detect),
      .iv_known       (iv_known),
      .iv_before      (iv_before),
      .iv_last        (iv_last),
      .iv_after       (iv_after),
      .geo_valid      (geo_valid),
      .geo_doppler    (geo_doppler),
      .geo_rate       (geo_rate),
      .beam_mast      (ho_beam_mast),
      .beam_mast_valid(ho_beam_mast_valid),
      .req_valid      (req_valid[`LSBF_SRC_TRK]),
      .req_ready      (req_ready[`LSBF_SRC_TRK]),
      .req_kind       (req_kind[`LSBF_SRC_TRK*`LSBF_KIND_W+:`LSBF_KIND_W]),
      .req_beam       (req_beam[`LSBF_SRC_TRK*2+:2]),
      .req_imm        (req_imm[`LSBF_SRC_TRK]),
      .req_epoch      (req_epoch[`LSBF_SRC_TRK]),
      .req_ts         (req_ts[`LSBF_SRC_TRK*`LSBF_TS_W+:`LSBF_TS_W]),
      .req_arg0       (req_arg0[`LSBF_SRC_TRK*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .req_arg1       (req_arg1[`LSBF_SRC_TRK*`LSBF_DATA_W+:`LSBF_DATA_W]),
      .rsp_valid      (rsp_valid),
      .rsp_src        (rsp_src),
      .trk_mode       (trk_mode)
  );

  lsbf_solver #(
      .N_ELEM(N_ELEM),
      .N_BEAM(N_BEAM)
  ) u_solver (
      .clk          (clk),
      .rst_n        (rst_n_solver),
      .ctl_rst      (ctl_rst),
      .cfg_load     (cfg_load),
      .cfg_q_thresh (cfg_q_thresh),
      .res_valid    (res_valid),
      .res_beam     (res_beam),
      .sol_h_rd_en  (sol_h_rd_en),
      .sol_h_rd_beam(sol_h_rd_beam),
      .sol_h_rd_elem(sol_h_rd_elem),
      .sol_h_rd_data(sol_h_rd_data),
      .h_exp        (h_exp),
      .e_ref        (e_ref),
      .snap_energy  (snap_energy),
      .snap_rd_en   (snap_rd_en),
      .snap_rd_beam (snap_rd_beam),
      .snap_rd_row  (snap_rd_row),
      .snap_rd_data (snap_rd_data),
      .gen_hold     (gen_hold),
      .gen_w_rd_en  (gen_w_rd_en),
      .gen_w_rd_beam(gen_w_rd_beam),
      .gen_w_rd_elem(gen_w_rd_elem),
      .gen_w_rd_data(gen_w_rd_data),
      .reg_w_rd_en  (reg_w_rd_en),
      .reg_w_rd_beam(reg_w_rd_beam),
      .reg_w_rd_elem(reg_w_rd_elem),
      .reg_w_rd_data(reg_w_rd_data),
      .sol_valid    (sol_valid),
      .sol_beam     (sol_beam),
      .sol_fallback (sol_fallback),
      .sol_weak     (sol_weak),
      .w_exp        (w_exp),
      .ev_weak      (ev_weak),
      .ev_fallback  (ev_fallback)
  );

endmodule
