# ============================================================================
# fw_pwr_domain.sby : domain handshake, two stored intervals
# ============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top fw_pwr_domain -G DEPTH=2 fw_pkg.sv fw_pwr_domain.sv fw_pwr_domain_props.sv
prep -top fw_pwr_domain

[files]
../rtl/fw_pkg.sv
../rtl/fw_pwr_domain.sv
fw_pwr_domain_props.sv
