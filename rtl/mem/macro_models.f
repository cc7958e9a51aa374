rtl/mem/macro_models/fakeram7_128x64.sv
rtl/mem/macro_models/fakeram7_2048x39.sv
rtl/mem/macro_models/fakeram7_256x256.sv
rtl/mem/macro_models/fakeram7_256x32.sv
rtl/mem/macro_models/fakeregfile_128x64.sv
