rtl/kh_pkg.sv
rtl/kh_rr_arb.sv
rtl/kh_fifo.sv
rtl/kh_ram_1r1w.sv
rtl/kh_clkgate.sv
rtl/kh_mem_drain.sv
rtl/kh_mem_port.sv
rtl/kh_mem.sv
rtl/kh_dbuf_rd.sv
rtl/kh_dbuf.sv
dv/unit/mem/tb_mem.sv
dv/formal/kh_sva_rr_arb.sv
dv/formal/kh_sva_dbuf.sv
