rtl/hsd_pkg.sv
rtl/hsd_rotate_pkg.sv
rtl/hsd_rotate_slice.sv
rtl/hsd_rotate_sqdist.sv
rtl/hsd_rotate_recip.sv
rtl/hsd_rotate_cost.sv
rtl/hsd_rotate_leaf.sv
rtl/hsd_rotate.sv
dv/chk/hsd_rotate_chk.sv
