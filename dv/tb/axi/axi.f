dv/tb/axi/hk_axi_bus_if.sv
dv/tb/axi/hk_axi_pkg.sv
