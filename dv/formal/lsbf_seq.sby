# Sequencer, time base and beam state rules at a small size: a queue of four entries and a
# 16-bit time base, so the count wraps unless the harness keeps it clear of the top bit

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DLSBF_BIND_SEQUENCER -DLSBF_BIND_TIMEBASE -I. lsbf_timebase.v lsbf_sequencer.v lsbf_beam_state.v lsbf_timebase_sva.sv lsbf_sequencer_sva.sv lsbf_beam_state_sva.sv lsbf_formal_sva.sv lsbf_seq_formal.sv --top lsbf_seq_formal
prep -top lsbf_seq_formal

[files]
lsbf_defs_full.vh ../../rtl/lsbf_defs.vh
../../rtl/lsbf_timebase.v
../../rtl/lsbf_sequencer.v
../../rtl/lsbf_beam_state.v
../sva/lsbf_timebase_sva.sv
../sva/lsbf_sequencer_sva.sv
../sva/lsbf_beam_state_sva.sv
../sva/lsbf_formal_sva.sv
lsbf_seq_formal.sv

[file lsbf_defs.vh]
`ifndef LSBF_FORMAL_DEFS_VH
`define LSBF_FORMAL_DEFS_VH
`include "lsbf_defs_full.vh"
`undef LSBF_TS_W
`define LSBF_TS_W 16
`undef LSBF_QUEUE_DEPTH
`define LSBF_QUEUE_DEPTH 4
`undef LSBF_QUEUE_CNT_W
`define LSBF_QUEUE_CNT_W 3
`undef LSBF_GUARD_LEN
`define LSBF_GUARD_LEN 4
`undef LSBF_RST_LEN
`define LSBF_RST_LEN 4
`endif
