+incdir+dv/loop
dv/top/tb_air_pkg.sv
dv/loop/tb_loop_mem.sv
dv/loop/tb_loop_link.sv
dv/loop/tb_loop_host.sv
dv/loop/tb_loop_top.sv
