dv/tb/fw_tb_cover.sv
