rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
rtl/hsd_rob.sv
dv/chk/hsd_rob_chk.sv
