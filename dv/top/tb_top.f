--timescale 1ps/1ps
+incdir+dv/top
dv/top/tb_plant_pkg.sv
dv/top/tb_stream_checker.sv
dv/top/tb_channelizer.sv
dv/top/tb_decoder.sv
dv/top/tb_host.sv
dv/top/tb_top.sv
