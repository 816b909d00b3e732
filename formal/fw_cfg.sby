# ============================================================================
# fw_cfg.sby : commit, swap and refused writes, two profiles
# ============================================================================

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_cfg -G NUM_TX=2 -G MAX_DEV=2 -G NUM_PROFILES=2 -G TABLE_DEPTH=4 -G TS_DEPTH=4 fw_pkg.sv fw_ram_sp.sv fw_cfg_check.sv fw_cfg_table.sv fw_cfg_irq.sv fw_cfg_regs.sv fw_cfg.sv fw_cfg_props.sv
prep -top fw_cfg

[files]
../rtl/fw_pkg.sv
../rtl/lib/fw_ram_sp.sv
../rtl/fw_cfg_check.sv
../rtl/fw_cfg_table.sv
../rtl/fw_cfg_irq.sv
../rtl/fw_cfg_regs.sv
../rtl/fw_cfg.sv
fw_cfg_props.sv
