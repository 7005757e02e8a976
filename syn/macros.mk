# Register-file macros of the platform that the RAM wrapper may place
# (rtl/tmw_ram_1r1w.sv). Synthesis and layout read their libraries and LEFs.
RAM_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
