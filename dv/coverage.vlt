`verilator_config

// The twiddle table is instanced in every transform stage, and counting its
// 2,049 case arms in each instance multiplies the model's size several times.
coverage_off -file "*/rtl/acq/rb_acq_twiddle_rom.sv"
coverage_off -file "*/rtl/models/*"
coverage_off -file "*/rtl/chk/*"
coverage_off -file "*/dv/*"
