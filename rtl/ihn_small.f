rtl/cfg/ihn_cfg_small.sv
rtl/ihn_pkg.sv
rtl/slice/ihn_trk_pkg.sv
rtl/lib/ihn_reset_sync.sv
rtl/lib/ihn_fifo.sv
rtl/lib/ihn_rr_arb.sv
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_pick.sv
rtl/lib/ihn_secded_enc.sv
rtl/lib/ihn_secded_dec.sv
rtl/lib/ihn_ram_1r1w.sv
rtl/slice/ihn_arb_credit.sv
rtl/slice/ihn_arb_pool.sv
rtl/slice/ihn_arb_sweep.sv
rtl/slice/ihn_arb_port.sv
rtl/slice/ihn_arb.sv
rtl/slice/ihn_hazard.sv
rtl/slice/ihn_sf_victim.sv
rtl/slice/ihn_sf.sv
rtl/slice/ihn_decide.sv
rtl/slice/ihn_rsp_queue.sv
rtl/slice/ihn_tracker_entry.sv
rtl/slice/ihn_tracker.sv
rtl/slice/ihn_snoop.sv
rtl/slice/ihn_amo_alu.sv
rtl/slice/ihn_dp_inbound.sv
rtl/slice/ihn_dp_outbound.sv
rtl/slice/ihn_datapath.sv
rtl/slice/ihn_memif.sv
rtl/slice/ihn_slice.sv
rtl/port/ihn_cport_rx.sv
rtl/port/ihn_cport_tx.sv
rtl/port/ihn_cport_owed.sv
rtl/port/ihn_cport.sv
rtl/port/ihn_io_pkg.sv
rtl/port/ihn_iobridge_issue.sv
rtl/port/ihn_iobridge_rd.sv
rtl/port/ihn_iobridge_wr.sv
rtl/port/ihn_iobridge.sv
rtl/port/ihn_xbar_merge.sv
rtl/port/ihn_xbar.sv
rtl/port/ihn_regs_perr.sv
rtl/port/ihn_regs_port.sv
rtl/port/ihn_regs_slice.sv
rtl/port/ihn_regs_io.sv
rtl/port/ihn_regs_dbg.sv
rtl/port/ihn_regs.sv
rtl/ihn_top.sv
