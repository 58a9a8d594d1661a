dv/tb/ihn_tb_acct_pkg.sv
dv/tb/ihn_tb_acct_port_mon.sv
dv/tb/ihn_tb_acct_slice_mon.sv
dv/tb/ihn_tb_acct_trk_mon.sv
dv/tb/ihn_tb_acct_bind.sv
