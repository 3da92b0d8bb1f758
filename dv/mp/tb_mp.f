+incdir+dv/tb
+incdir+dv/mp
dv/tb/tb_pkg.sv
dv/mp/tb_mp_pkg.sv
dv/mp/tb_mp.sv
