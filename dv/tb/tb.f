+incdir+rtl
-f rtl/lpm.f
dv/checkers/pnj_checkers.sv
dv/model/pnj_queue_trace.sv
dv/tb/pnj_backdoor.sv
+incdir+dv/tb
dv/tb/pnj_tb_if.sv
dv/tb/pnj_tb_pkg.sv
dv/tb/tb.sv
