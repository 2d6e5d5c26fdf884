// Context bank with forwarding
module jd_ctx_bank #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter logic [WIDTH-1:0] CLEAR_WORD = '0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               owner_bank_read,
    input  jd_pkg::channel_t                   owner_bank_read_channel,
    output logic                   [WIDTH-1:0] bank_owner_read_data,
    input  logic                               owner_bank_write,
    input  jd_pkg::channel_t                   owner_bank_write_channel,
    input  logic                   [WIDTH-1:0] owner_bank_write_data,
    input  jd_pkg::channel_clear_t             ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] write_index;
  logic [INDEX_WIDTH-1:0] clear_index;
  logic [NUM_CHANNELS-1:0] valid_bits;
  logic [NUM_CHANNELS-1:0] valid_bits_next;

  logic ram_write_s1;
  jd_pkg::channel_t ram_write_channel_s1;
  logic [WIDTH-1:0] ram_write_data_s1;
  logic [WIDTH-1:0] ram_read_data_s1;

  logic read_hits_owner_write;
  logic read_hits_ram_write;
  logic read_hits_clear;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;
  logic read_valid_s1;
  logic forward_hit_s1;
  logic [WIDTH-1:0] forward_data_s1;
  logic late_write_hit_s1;
  logic late_clear_hit_s1;
  logic [WIDTH-1:0] read_word_s1;
  logic read_word_valid_s1;

  assign read_index  = owner_bank_read_channel[INDEX_WIDTH-1:0];
  assign write_index = owner_bank_write_channel[INDEX_WIDTH-1:0];
  assign clear_index = ingress_ctx_clear.channel[INDEX_WIDTH-1:0];

  // Stage the write ahead of the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_s1 <= 1'b0;
    end else begin
      ram_write_s1 <= owner_bank_write;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_bank_write) begin
      ram_write_channel_s1 <= owner_bank_write_channel;
      ram_write_data_s1 <= owner_bank_write_data;
    end
  end

  jd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(NUM_CHANNELS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (owner_bank_read),
      .read_address (read_index),
      .read_data    (ram_read_data_s1),
      .write_enable (ram_write_s1),
      .write_address(ram_write_channel_s1[INDEX_WIDTH-1:0]),
      .write_data   (ram_write_data_s1),
      .write_mask   ('1)
  );

  // Set valid bits on writes, then apply the clear
  always_comb begin
    valid_bits_next = valid_bits;
    if (owner_bank_write) begin
      valid_bits_next[write_index] = 1'b1;
    end
    if (ingress_ctx_clear.valid) begin
      valid_bits_next[clear_index] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_bits <= '0;
    end else if (owner_bank_write || ingress_ctx_clear.valid) begin
      valid_bits <= valid_bits_next;
    end
  end

  // Match the read against writes the RAM does not hold yet
  assign read_hits_owner_write = owner_bank_write
      && (owner_bank_write_channel == owner_bank_read_channel);
  assign read_hits_ram_write = ram_write_s1 && (ram_write_channel_s1 == owner_bank_read_channel);
  assign read_hits_clear = ingress_ctx_clear.valid
      && (ingress_ctx_clear.channel == owner_bank_read_channel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_valid_s1 <= 1'b0;
      forward_hit_s1 <= 1'b0;
    end else begin
      read_s1 <= owner_bank_read;
      if (owner_bank_read) begin
        read_valid_s1  <= (valid_bits[read_index] || read_hits_owner_write) && !read_hits_clear;
        forward_hit_s1 <= read_hits_owner_write || read_hits_ram_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (owner_bank_read) begin
      read_channel_s1 <= owner_bank_read_channel;
    end
    if (owner_bank_read && (read_hits_owner_write || read_hits_ram_write)) begin
      forward_data_s1 <= read_hits_owner_write ? owner_bank_write_data : ram_write_data_s1;
    end
  end

  // Merge a write or clear of the data cycle, newest first
  assign late_write_hit_s1 = owner_bank_write && (owner_bank_write_channel == read_channel_s1);
  assign late_clear_hit_s1 = ingress_ctx_clear.valid
      && (ingress_ctx_clear.channel == read_channel_s1);

  always_comb begin
    if (late_write_hit_s1) begin
      read_word_s1 = owner_bank_write_data;
    end else if (forward_hit_s1) begin
      read_word_s1 = forward_data_s1;
    end else begin
      read_word_s1 = ram_read_data_s1;
    end
  end

  assign read_word_valid_s1 = read_s1 && (read_valid_s1 || late_write_hit_s1) && !late_clear_hit_s1;
  assign bank_owner_read_data = read_word_valid_s1 ? read_word_s1 : CLEAR_WORD;

endmodule
