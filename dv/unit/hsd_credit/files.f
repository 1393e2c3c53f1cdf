rtl/hsd_pkg.sv
rtl/hsd_credit.sv
dv/unit/hsd_credit/tb_hsd_credit.sv
