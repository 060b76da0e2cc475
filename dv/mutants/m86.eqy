[gold]
read_slang gold/rtl/tdy_pkg.sv gold/rtl/tdy_tag_pkg.sv gold/rtl/tdy_tag_upd.sv --top tdy_tag_upd
prep -top tdy_tag_upd

[gate]
read_slang rtl/tdy_pkg.sv rtl/tdy_tag_pkg.sv rtl/tdy_tag_upd.sv --top tdy_tag_upd
prep -top tdy_tag_upd

[strategy sat]
use sat
depth 5

[collect *]
group *
