[gold]
read_slang --keep-hierarchy -F gold/rtl/tdy_rc.f -F gold/rtl/macros.f --top tdy_rc
hierarchy -top tdy_rc
blackbox =* =tdy_rc %d
prep -top tdy_rc

[gate]
read_slang --keep-hierarchy -F rtl/tdy_rc.f -F rtl/macros.f --top tdy_rc
hierarchy -top tdy_rc
blackbox =* =tdy_rc %d
prep -top tdy_rc

[strategy sat]
use sat
depth 5

[collect *]
group *
