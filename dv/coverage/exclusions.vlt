`verilator_config

// Testbenches and checkers are not part of the product, so they count toward no figure
coverage_off -file "*/dv/*"

// The macro models are simulation stand-ins for the PDK memories, which layout replaces
coverage_off -file "*/rtl/macros/*"
