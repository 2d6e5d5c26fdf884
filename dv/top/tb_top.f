--timescale 1ps/1ps
+incdir+dv/top
+incdir+dv/common
dv/top/tb_plant_pkg.sv
dv/top/tb_stream_checker.sv
dv/top/tb_channelizer.sv
dv/top/tb_decoder.sv
dv/common/tb_axil_host_pkg.sv
dv/common/tb_axil_if.sv
dv/top/tb_top.sv
