[tasks]
sources64

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mz_irq_formal mz_pkg.sv mz_irq_arb.sv mz_irq.sv mz_irq_formal.sv
prep -top mz_irq_formal

[files]
../../../rtl/mz_pkg.sv
../../../rtl/irq/mz_irq_arb.sv
../../../rtl/irq/mz_irq.sv
mz_irq_formal.sv
