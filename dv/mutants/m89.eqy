[gold]
read_slang gold/rtl/tdy_pkg.sv dv/mutants/tdy_eq_win_match.sv --top tdy_eq_win_match
prep -top tdy_eq_win_match

[gate]
read_slang rtl/tdy_pkg.sv dv/mutants/tdy_eq_win_match.sv --top tdy_eq_win_match
prep -top tdy_eq_win_match

[strategy sat]
use sat
depth 5

[collect *]
group *
