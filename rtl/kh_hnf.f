rtl/kh_pkg.sv
rtl/kh_sf_pkg.sv
rtl/kh_pocq_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
rtl/kh_ram_sp.sv
rtl/kh_ram_1r1w.sv
rtl/kh_clkgate.sv
rtl/kh_sync.sv
rtl/kh_link_rx_chan.sv
rtl/kh_link_rx_ctl.sv
rtl/kh_link_tx_chan.sv
rtl/kh_link_tx_ctl.sv
rtl/kh_link_dat_merge.sv
rtl/kh_link_err.sv
rtl/kh_link_fwd.sv
rtl/kh_link.sv
rtl/kh_admit.sv
rtl/kh_excl.sv
rtl/kh_pocq_arb.sv
rtl/kh_pocq_cam.sv
rtl/kh_pocq_entry.sv
rtl/kh_pocq_victim.sv
rtl/kh_pocq_free.sv
rtl/kh_pocq_order.sv
rtl/kh_pocq_err.sv
rtl/kh_pocq_direct.sv
rtl/kh_pocq_issue.sv
rtl/kh_pocq.sv
rtl/kh_sf_vb.sv
rtl/kh_sf_sweep.sv
rtl/kh_sf_set_state.sv
rtl/kh_sf_report.sv
rtl/kh_sf_bank.sv
rtl/kh_sf.sv
rtl/kh_snp.sv
rtl/kh_mem_drain.sv
rtl/kh_mem_port.sv
rtl/kh_mem.sv
rtl/kh_dbuf_rd.sv
rtl/kh_dbuf.sv
rtl/kh_amo_alu.sv
rtl/kh_amo.sv
rtl/kh_regs_evt_sum.sv
rtl/kh_regs_cnt.sv
rtl/kh_regs_errlog.sv
rtl/kh_regs.sv
rtl/kh_pwr_coh.sv
rtl/kh_pwr_way.sv
rtl/kh_pwr_q.sv
rtl/kh_pwr.sv
rtl/kh_hnf.sv
