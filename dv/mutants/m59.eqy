[gold]
read_slang gold/rtl/tdy_pkg.sv gold/rtl/tdy_axi_out_pkg.sv dv/mutants/tdy_eq_lane_mask.sv --top tdy_eq_lane_mask
prep -top tdy_eq_lane_mask

[gate]
read_slang rtl/tdy_pkg.sv rtl/tdy_axi_out_pkg.sv dv/mutants/tdy_eq_lane_mask.sv --top tdy_eq_lane_mask
prep -top tdy_eq_lane_mask

[strategy sat]
use sat
depth 5

[collect *]
group *
