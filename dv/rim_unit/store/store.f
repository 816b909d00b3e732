rtl/lib/fw_ram_2p.sv
rtl/rim/fw_rim_pkg.sv
rtl/rim/fw_rim_store.sv
rtl/rim/fw_rim_mask.sv
dv/models/fakeregfile_128x64.sv
dv/rim_unit/store/tb_rim_store.sv
