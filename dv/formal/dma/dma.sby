[tasks]
bmc
progress
cover

[options]
bmc: mode bmc
bmc: depth 27
progress: mode bmc
progress: depth 30
cover: mode cover
cover: depth 36
cover: vcd off

[engines]
bmc: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
~progress: read_slang --no-implicit-memories -D SYNTHESIS --top rb_host_dma_formal rb_pkg.sv rb_record_if.sv rb_ram_sp.sv rb_host_ring.sv rb_host_dma.sv rb_host_dma_formal.sv
progress: read_slang --no-implicit-memories -D SYNTHESIS -D PROGRESS --top rb_host_dma_formal rb_pkg.sv rb_record_if.sv rb_ram_sp.sv rb_host_ring.sv rb_host_dma.sv rb_host_dma_formal.sv
prep -top rb_host_dma_formal
memory_map
opt -fast

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/if/rb_record_if.sv
../../../rtl/lib/rb_ram_sp.sv
../../../rtl/host/rb_host_ring.sv
../../../rtl/host/rb_host_dma.sv
rb_host_dma_formal.sv
