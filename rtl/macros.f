rtl/macros/ldg_macro_1p_model.sv
rtl/macros/ldg_macro_1r1w_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
