+incdir+common
pkg/cph_pkg.sv
loop/cph_loop_pkg.sv
corr/cph_corr_pkg.sv
common/cph_ram_1r1w.sv
common/cph_ram_sp.sv
common/cph_rst_sync.sv
common/cph_sync.sv
code/cph_code.sv
code/cph_code_step.sv
corr/cph_corr.sv
corr/cph_corr_cmd.sv
corr/cph_corr_engine.sv
corr/cph_corr_nco.sv
corr/cph_corr_accum.sv
corr/cph_corr_status.sv
corr/cph_corr_mbox.sv
corr/cph_corr_regs.sv
fe/cph_fe.sv
fe/cph_fe_hist.sv
meas/cph_meas.sv
meas/cph_meas_mark.sv
meas/cph_meas_sched.sv
meas/cph_meas_set.sv
meas/cph_meas_regs.sv
loop/cph_loop.sv
loop/cph_loop_cordic.sv
loop/cph_loop_core.sv
loop/cph_loop_seq.sv
loop/cph_loop_filter.sv
loop/cph_loop_div.sv
loop/cph_loop_intake.sv
loop/cph_loop_sync.sv
loop/cph_loop_cn0.sv
loop/cph_loop_mul.sv
loop/cph_loop_regs.sv
acq/cph_acq.sv
acq/cph_acq_bank.sv
acq/cph_acq_capture.sv
acq/cph_acq_cell.sv
acq/cph_acq_mag.sv
acq/cph_acq_noncoh.sv
acq/cph_acq_replica.sv
acq/cph_acq_snapshot.sv
acq/cph_acq_tracker.sv
acq/cph_acq_regs.sv
host/cph_host.sv
host/cph_host_arb.sv
host/cph_host_irq.sv
host/cph_host_cmd.sv
host/cph_host_regs.sv
host/cph_host_ring.sv
top/cph_top.sv
