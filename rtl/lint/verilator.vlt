`verilator_config

// The macro models are simulation stand-ins for PDK memories and use X on purpose
lint_off -file "*/rtl/macros/*"
