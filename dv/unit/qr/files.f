rtl/hsd_pkg.sv
rtl/hsd_qr_rsqrt_rom.sv
rtl/hsd_qr_recip_rom.sv
rtl/hsd_qr_diag.sv
rtl/hsd_qr.sv
dv/chk/hsd_qr_chk.sv
