rtl/kh_pkg.sv
rtl/kh_link_fwd.sv
dv/unit/link/tb_link_fwd.sv
