+define+ALB_ASAP7_MACROS
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeregfile_128x64.sv
