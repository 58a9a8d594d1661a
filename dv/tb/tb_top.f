dv/tb/ihn_tb_pkg.sv
dv/tb/ihn_tb_cluster.sv
dv/tb/ihn_tb_mem.sv
dv/tb/ihn_tb_slice_mon.sv
dv/tb/ihn_tb_incl_mon.sv
dv/tb/ihn_tb_sweep_mon.sv
dv/tb/ihn_tb_tracker_mon.sv
dv/tb/ihn_tb_life_mon.sv
dv/tb/ihn_tb_resend_mon.sv
dv/tb/ihn_tb_io.sv
dv/tb/ihn_tb_driven_port.sv
dv/tb/ihn_tb_slice_filler.sv
dv/tb/tb_top.sv
dv/model/ihn_tb_model.c
dv/model/ihn_tb_io_model.c
