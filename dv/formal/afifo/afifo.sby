[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 48
cover: mode cover
cover: depth 48
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang --top rb_afifo_formal rb_sync_bit.sv rb_sync_rst.sv rb_flush_lead.sv rb_flush_follow.sv rb_afifo.sv rb_afifo_formal.sv
prep -top rb_afifo_formal

[files]
../../../rtl/lib/rb_sync_bit.sv
../../../rtl/lib/rb_sync_rst.sv
../../../rtl/lib/rb_flush_lead.sv
../../../rtl/lib/rb_flush_follow.sv
../../../rtl/lib/rb_afifo.sv
rb_afifo_formal.sv
