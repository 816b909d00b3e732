# ============================================================================
# fw_rlc_fifo.sby : FIFO order and loss at the close queue's DEPTH 40
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_fifo -G WIDTH=35 -G DEPTH=40 fw_fifo.sv fw_fifo_props.sv fw_rlc_fifo_props.sv
prep -top fw_fifo

[files]
../rtl/lib/fw_fifo.sv
fw_fifo_props.sv
fw_rlc_fifo_props.sv
