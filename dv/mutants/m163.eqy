[gold]
read_slang -D SYNTHESIS gold/rtl/tdy_pkg.sv gold/rtl/tdy_mac_unpack.sv --top tdy_mac_unpack
prep -top tdy_mac_unpack

[gate]
read_slang -D SYNTHESIS rtl/tdy_pkg.sv rtl/tdy_mac_unpack.sv --top tdy_mac_unpack
prep -top tdy_mac_unpack

[strategy sat]
use sat
depth 5

[collect *]
group *
