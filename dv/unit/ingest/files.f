rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_ingest_walk.sv
rtl/hsd_ingest_out.sv
rtl/hsd_ingest.sv
dv/chk/hsd_ingest_chk.sv
