// simulation only: models of the platform's register-file macros, which synthesis takes from their libraries
rtl/macros/tmw_regfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
