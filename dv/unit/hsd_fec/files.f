rtl/hsd_pkg.sv
rtl/hsd_fec_pkg.sv
rtl/hsd_fec_enc.sv
rtl/hsd_fec_dec.sv
dv/unit/hsd_fec/hsd_fec_pair.sv
dv/unit/hsd_fec/tb_hsd_fec.sv
