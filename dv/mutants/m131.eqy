[gold]
read_slang gold/rtl/tdy_pkg.sv gold/rtl/tdy_axi_out_pkg.sv gold/rtl/tdy_axi_out_share.sv --top tdy_axi_out_share
prep -top tdy_axi_out_share

[gate]
read_slang rtl/tdy_pkg.sv rtl/tdy_axi_out_pkg.sv rtl/tdy_axi_out_share.sv --top tdy_axi_out_share
prep -top tdy_axi_out_share

[strategy sat]
use sat
depth 5

[collect *]
group *
