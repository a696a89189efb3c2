rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_rstore.sv
dv/chk/hsd_rstore_chk.sv
