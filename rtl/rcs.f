// ============================================================================
// rcs.f : RTL file list of the chirp sequencer
// ============================================================================

rtl/fw_pkg.sv
rtl/lib/fw_sync.sv
rtl/lib/fw_clkgate.sv
rtl/lib/fw_fifo.sv
rtl/lib/fw_ram_sp.sv
rtl/fw_cfg_check.sv
rtl/fw_cfg_table.sv
rtl/fw_cfg_irq.sv
rtl/fw_cfg_regs.sv
rtl/fw_cfg.sv
rtl/fw_sched_period.sv
rtl/fw_sched_walker.sv
rtl/fw_sched.sv
rtl/fw_ramp.sv
rtl/fw_txrx.sv
rtl/fw_csync_pkg.sv
rtl/fw_csync_rx.sv
rtl/fw_csync_launch.sv
rtl/fw_csync_fs.sv
rtl/fw_csync_ctrl.sv
rtl/fw_csync_round.sv
rtl/fw_csync_est.sv
rtl/fw_csync.sv
rtl/fw_tbase.sv
rtl/fw_pwr_domain.sv
rtl/fw_pwr.sv
rtl/fw_rcs_top.sv
