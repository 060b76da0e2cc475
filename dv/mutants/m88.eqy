[gold]
read_slang gold/rtl/tdy_pkg.sv gold/rtl/tdy_regs_pkg.sv dv/mutants/tdy_eq_glb_ctl_reset.sv --top tdy_eq_glb_ctl_reset
prep -top tdy_eq_glb_ctl_reset

[gate]
read_slang rtl/tdy_pkg.sv rtl/tdy_regs_pkg.sv dv/mutants/tdy_eq_glb_ctl_reset.sv --top tdy_eq_glb_ctl_reset
prep -top tdy_eq_glb_ctl_reset

[strategy sat]
use sat
depth 5

[collect *]
group *
