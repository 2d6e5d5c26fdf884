// AXI4-Lite wires of the block

// Declare the host port, as tb_axil_connect.svh names it
logic [13:0] host_dmd_awaddr;
logic [2:0] host_dmd_awprot;
logic host_dmd_awvalid;
logic dmd_host_awready;
logic [31:0] host_dmd_wdata;
logic [3:0] host_dmd_wstrb;
logic host_dmd_wvalid;
logic dmd_host_wready;
logic [1:0] dmd_host_bresp;
logic dmd_host_bvalid;
logic host_dmd_bready;
logic [13:0] host_dmd_araddr;
logic [2:0] host_dmd_arprot;
logic host_dmd_arvalid;
logic dmd_host_arready;
logic [31:0] dmd_host_rdata;
logic [1:0] dmd_host_rresp;
logic dmd_host_rvalid;
logic host_dmd_rready;

// Declare the interrupt
logic dmd_host_irq;
