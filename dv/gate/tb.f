+define+PNJ_GATE
+incdir+dv/tb
dv/models/fakeram7_2048x39.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeregfile_128x64.sv
dv/tb/pnj_tb_if.sv
dv/tb/pnj_tb_pkg.sv
dv/tb/tb.sv
