rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
rtl/hsd_rob_apr.sv
dv/chk/hsd_rob_apr_chk.sv
