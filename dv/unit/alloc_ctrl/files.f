rtl/hsd_pkg.sv
rtl/hsd_alloc_ctrl.sv
dv/chk/hsd_alloc_ctrl_chk.sv
