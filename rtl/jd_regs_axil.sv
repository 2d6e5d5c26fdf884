// AXI4-Lite slave of the register block
module jd_regs_axil
  import jd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ports_open,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_awaddr,
    input  logic                       host_dmd_awvalid,
    output logic                       dmd_host_awready,
    input  logic [AXIL_DATA_WIDTH-1:0] host_dmd_wdata,
    input  logic [AXIL_STRB_WIDTH-1:0] host_dmd_wstrb,
    input  logic                       host_dmd_wvalid,
    output logic                       dmd_host_wready,
    output logic [                1:0] dmd_host_bresp,
    output logic                       dmd_host_bvalid,
    input  logic                       host_dmd_bready,
    input  logic [AXIL_ADDR_WIDTH-1:0] host_dmd_araddr,
    input  logic                       host_dmd_arvalid,
    output logic                       dmd_host_arready,
    output logic [AXIL_DATA_WIDTH-1:0] dmd_host_rdata,
    output logic [                1:0] dmd_host_rresp,
    output logic                       dmd_host_rvalid,
    input  logic                       host_dmd_rready,

    // Write toward the registers
    output logic                       write_perform,
    output logic [AXIL_ADDR_WIDTH-1:0] write_address,
    output logic [AXIL_DATA_WIDTH-1:0] write_data,
    output logic [AXIL_STRB_WIDTH-1:0] write_strobe,
    input  logic                       write_error,

    // Read toward the registers
    output logic                       read_pending,
    output logic [AXIL_ADDR_WIDTH-1:0] read_address,
    input  logic                       read_perform,
    input  logic                       read_error,
    input  logic [AXIL_DATA_WIDTH-1:0] read_word_s1
);

  localparam logic [1:0] RESPONSE_OKAY = 2'b00;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;

  logic write_address_held;
  logic write_data_held;
  logic write_address_taken;
  logic write_data_taken;
  logic read_returning_s1;
  logic read_error_s1;

  // Accept the write address and data independently
  assign dmd_host_awready = ports_open && !write_address_held && !dmd_host_bvalid;
  assign dmd_host_wready = ports_open && !write_data_held && !dmd_host_bvalid;
  assign write_perform = write_address_held && write_data_held && !dmd_host_bvalid;
  assign write_address_taken = host_dmd_awvalid && dmd_host_awready;
  assign write_data_taken = host_dmd_wvalid && dmd_host_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_held <= 1'b0;
      write_data_held <= 1'b0;
      dmd_host_bvalid <= 1'b0;
      dmd_host_bresp <= RESPONSE_OKAY;
    end else begin
      // Set a held flag on its handshake and clear it on the write
      // Keep each flag a single choice. The handshake and the write never meet, and as an if
      // with an else-if they became a parallel choice with an x default in the equivalence
      // reference.
      if (write_address_taken || write_perform) begin
        write_address_held <= write_address_taken;
      end
      if (write_data_taken || write_perform) begin
        write_data_held <= write_data_taken;
      end
      if (write_perform) begin
        dmd_host_bvalid <= 1'b1;
        dmd_host_bresp  <= write_error ? RESPONSE_SLVERR : RESPONSE_OKAY;
      end else if (host_dmd_bready) begin
        dmd_host_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_address_taken) begin
      write_address <= host_dmd_awaddr;
    end
    if (write_data_taken) begin
      write_data   <= host_dmd_wdata;
      write_strobe <= host_dmd_wstrb;
    end
  end

  // Accept one read at a time
  assign dmd_host_arready = ports_open && !read_pending && !read_returning_s1 && !dmd_host_rvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_returning_s1 <= 1'b0;
      read_error_s1 <= 1'b0;
      dmd_host_rvalid <= 1'b0;
      dmd_host_rresp <= RESPONSE_OKAY;
      dmd_host_rdata <= '0;
    end else begin
      if (host_dmd_arvalid && dmd_host_arready) begin
        read_pending <= 1'b1;
      end else if (read_perform) begin
        read_pending <= 1'b0;
      end
      read_returning_s1 <= read_perform;
      if (read_perform) begin
        read_error_s1 <= read_error;
      end

      // Return the word a cycle after the read
      if (read_returning_s1) begin
        dmd_host_rvalid <= 1'b1;
        dmd_host_rresp  <= read_error_s1 ? RESPONSE_SLVERR : RESPONSE_OKAY;
        dmd_host_rdata  <= read_error_s1 ? '0 : read_word_s1;
      end else if (host_dmd_rready) begin
        dmd_host_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_dmd_arvalid && dmd_host_arready) begin
      read_address <= host_dmd_araddr;
    end
  end

endmodule
