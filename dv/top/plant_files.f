--timescale 1ps/1ps
dv/top/tb_plant_pkg.sv
dv/top/tb_channelizer.sv
dv/top/tb_plant.sv
