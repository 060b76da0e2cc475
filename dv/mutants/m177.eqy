[gold]
read_slang -D SYNTHESIS gold/rtl/tdy_pkg.sv gold/rtl/tdy_ord_tx_credit.sv --top tdy_ord_tx_credit
prep -top tdy_ord_tx_credit

[gate]
read_slang -D SYNTHESIS rtl/tdy_pkg.sv rtl/tdy_ord_tx_credit.sv --top tdy_ord_tx_credit
prep -top tdy_ord_tx_credit

[strategy sat]
use sat
depth 5

[collect *]
group *
