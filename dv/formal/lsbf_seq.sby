# Bounded proof of the sequencer, time base and beam state rules
# Run it from this folder with a work folder outside the tree, for example
# sby -d ../../build/formal lsbf_seq.sby (about 15 minutes at depth 20).

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. lsbf_timebase.v lsbf_sequencer.v lsbf_beam_state.v lsbf_timebase_sva.sv lsbf_sequencer_sva.sv lsbf_beam_state_sva.sv lsbf_seq_formal.sv --top lsbf_seq_formal
prep -top lsbf_seq_formal

[files]
../../rtl/lsbf_defs.vh
../../rtl/lsbf_timebase.v
../../rtl/lsbf_sequencer.v
../../rtl/lsbf_beam_state.v
../sva/lsbf_timebase_sva.sv
../sva/lsbf_sequencer_sva.sv
../sva/lsbf_beam_state_sva.sv
lsbf_seq_formal.sv
