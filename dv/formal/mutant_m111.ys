# Equivalence of the navigation registers with the deliberate fault m111, at four elements, one beam, one tap and 16 masts
# make mutants lays out the folder: gold/ holds the RTL, rtl/ the faulty copy

# Keep the register block and the navigation registers of the top level
# The window offset comes from the register block's decode, so the pair is proved together. Every other
# unit is removed and the nets it drove become free inputs. The decode flag is left unpaired, because it
# differs for offsets that the register block never sends to the window.
read_verilog -sv -Igold gold/lsbf_regs_glb.v gold/lsbf_regs_beam.v gold/lsbf_regs_elem.v gold/lsbf_regs_coef.v gold/lsbf_irq.v gold/lsbf_regs_nav.v gold/lsbf_regs.v gold/lsbf_rst_buf.v dv/macros/BUFx12f_ASAP7_75t_R.v gold/lsbf_top.v
chparam -set N_ELEM 4 -set N_BEAM 1 -set N_TAP 1 -set N_MAST 16 lsbf_top
hierarchy -top lsbf_top
delete lsbf_top/c:* lsbf_top/c:$* %d lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u lsbf_top/c:u_rst_* %u %d
delete -port lsbf_top/w:*
setundef -undriven -expose lsbf_top
expose lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u %co1 lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u %d
rename lsbf_top gold
prep -flatten -top gold
rename -hide gold/w:u_regs_nav.mapped
design -stash gold

# Read the faulty copy the same way
read_verilog -sv -Irtl rtl/lsbf_regs_glb.v rtl/lsbf_regs_beam.v rtl/lsbf_regs_elem.v rtl/lsbf_regs_coef.v rtl/lsbf_irq.v rtl/lsbf_regs_nav.v rtl/lsbf_regs.v rtl/lsbf_rst_buf.v dv/macros/BUFx12f_ASAP7_75t_R.v rtl/lsbf_top.v
chparam -set N_ELEM 4 -set N_BEAM 1 -set N_TAP 1 -set N_MAST 16 lsbf_top
hierarchy -top lsbf_top
delete lsbf_top/c:* lsbf_top/c:$* %d lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u lsbf_top/c:u_rst_* %u %d
delete -port lsbf_top/w:*
setundef -undriven -expose lsbf_top
expose lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u %co1 lsbf_top/c:u_regs lsbf_top/c:u_regs_nav %u %d
rename lsbf_top gate
prep -flatten -top gate
rename -hide gate/w:u_regs_nav.mapped
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Pair the registers by name and prove every pair from the two cycles before it
# equiv_induct is left out, because it takes every pair as equal in the first cycles without proving it.
# Cells that both copies compute from the same inputs are merged first, so that only the changed
# logic needs a SAT call.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
opt_merge
equiv_simple -seq 2
equiv_status -assert
