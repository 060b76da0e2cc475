[gold]
read_slang -D SYNTHESIS gold/rtl/tdy_pkg.sv gold/rtl/tdy_regs_pkg.sv gold/rtl/tdy_fifo.sv gold/rtl/tdy_msg_irq.sv gold/rtl/tdy_msg_tx.sv gold/rtl/tdy_msg.sv dv/mutants/tdy_eq_msg_ready.sv --top tdy_eq_msg_ready
prep -top tdy_eq_msg_ready

[gate]
read_slang -D SYNTHESIS rtl/tdy_pkg.sv rtl/tdy_regs_pkg.sv rtl/tdy_fifo.sv rtl/tdy_msg_irq.sv rtl/tdy_msg_tx.sv rtl/tdy_msg.sv dv/mutants/tdy_eq_msg_ready.sv --top tdy_eq_msg_ready
prep -top tdy_eq_msg_ready

[strategy sat]
use sat
depth 5

[collect *]
group *
