[tasks]
bmc
cover

[options]
# a bounded proof of 24 cycles: the four-entry queue fills, drains and fills again, and every
# job of the first 16 arrivals can be the tracked one
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS --top rb_dec_queue_formal rb_pkg.sv rb_dec_pkg.sv rb_ram_sp.sv rb_dec_queue.sv rb_dec_queue_formal.sv
prep -top rb_dec_queue_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/dec/rb_dec_pkg.sv
../../../rtl/lib/rb_ram_sp.sv
../../../rtl/dec/rb_dec_queue.sv
rb_dec_queue_formal.sv
