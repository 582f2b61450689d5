rtl/kh_pkg.sv
rtl/kh_sf_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
rtl/kh_ram_sp.sv
rtl/kh_clkgate.sv
rtl/kh_sf_vb.sv
rtl/kh_sf_sweep.sv
rtl/kh_sf_set_state.sv
rtl/kh_sf_report.sv
rtl/kh_sf_bank.sv
rtl/kh_sf.sv
dv/unit/sf/tb_kh_sf.sv
dv/formal/kh_sva_rr_arb.sv
dv/formal/kh_sva_sf_ecc.sv
