# ============================================================================
# fw_fifo.sby : FIFO order, loss and level, DEPTH 4
# ============================================================================

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_fifo -G WIDTH=8 -G DEPTH=4 fw_fifo.sv fw_fifo_props.sv
prep -top fw_fifo

[files]
../rtl/lib/fw_fifo.sv
fw_fifo_props.sv
