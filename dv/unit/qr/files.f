rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_qr_pkg.sv
rtl/hsd_qr_rsqrt_rom.sv
rtl/hsd_qr_recip_rom.sv
rtl/hsd_qr_diag.sv
rtl/hsd_qr_delay.sv
rtl/hsd_qr_row.sv
rtl/hsd_rotate_slice.sv
rtl/hsd_rotate_sqdist.sv
rtl/hsd_qr_node.sv
rtl/hsd_qr_babai.sv
rtl/hsd_qr_wchain.sv
rtl/hsd_qr_tree.sv
rtl/hsd_qr_select.sv
rtl/hsd_qr_ctrl.sv
rtl/hsd_qr.sv
dv/chk/hsd_qr_chk.sv
