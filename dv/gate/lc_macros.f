+define+RZ_LC_ASAP7_MACROS
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeregfile_128x64.sv
