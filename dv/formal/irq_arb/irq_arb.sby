[tasks]
sources64

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mz_irq_arb_formal mz_pkg.sv mz_irq_arb.sv mz_irq_arb_formal.sv
prep -top mz_irq_arb_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/irq/mz_irq_arb.sv
mz_irq_arb_formal.sv
