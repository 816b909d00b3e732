+incdir+dv/tb
dv/models/fakeram7_256x32.sv
dv/tb/fw_tb_pkg.sv
dv/tb/fw_tb_pwr.sv
dv/tb/fw_tb_phy.sv
dv/tb/tb_top.sv
