rtl/hsd_pkg.sv
rtl/hsd_lane_map.sv
dv/unit/hsd_lane_map/tb_hsd_lane_map_bonded.sv
