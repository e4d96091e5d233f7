// PDK memory models for simulation
rtl/macros/hem_sram_model.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram7_2048x39.v
