// Block-rate pending slot
module jd_ctx_slot #(
    parameter int unsigned WIDTH = jd_pkg::GAIN_WIDTH,
    parameter int unsigned NUM_CHANNELS = jd_pkg::NUM_CHANNELS,
    parameter int unsigned COUNT_WIDTH = jd_pkg::SAMPLE_COUNT_WIDTH
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     producer_slot_write,
    input  jd_pkg::channel_t                         producer_slot_channel,
    input  logic                   [      WIDTH-1:0] producer_slot_value,
    input  logic                   [COUNT_WIDTH-1:0] producer_slot_apply_count,
    input  logic                                     consumer_slot_read,
    input  jd_pkg::channel_t                         consumer_slot_channel,
    input  logic                   [COUNT_WIDTH-1:0] consumer_slot_count,
    output logic                                     slot_consumer_due,
    output logic                   [      WIDTH-1:0] slot_consumer_value,
    input  jd_pkg::channel_clear_t                   ingress_ctx_clear
);

  localparam int unsigned INDEX_WIDTH = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  typedef struct packed {
    logic [COUNT_WIDTH-1:0] apply_count;
    logic [WIDTH-1:0]       value;
  } slot_entry_t;

  logic [INDEX_WIDTH-1:0] read_index;
  logic [INDEX_WIDTH-1:0] write_index;
  logic [INDEX_WIDTH-1:0] clear_index;
  slot_entry_t write_entry;
  logic [NUM_CHANNELS-1:0] pending;
  logic [NUM_CHANNELS-1:0] pending_next;

  logic read_hits_write;
  logic read_hits_due;
  logic read_hits_clear;
  logic read_s1;
  jd_pkg::channel_t read_channel_s1;
  logic [COUNT_WIDTH-1:0] read_count_s1;
  logic read_pending_s1;
  logic forward_hit_s1;
  slot_entry_t forward_entry_s1;
  slot_entry_t ram_entry_s1;
  slot_entry_t read_entry_s1;
  logic due_s1;

  assign read_index  = consumer_slot_channel[INDEX_WIDTH-1:0];
  assign write_index = producer_slot_channel[INDEX_WIDTH-1:0];
  assign clear_index = ingress_ctx_clear.channel[INDEX_WIDTH-1:0];
  assign write_entry = '{apply_count: producer_slot_apply_count, value: producer_slot_value};

  jd_ram_1r1w #(
      .WIDTH($bits(slot_entry_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (consumer_slot_read),
      .read_address (read_index),
      .read_data    (ram_entry_s1),
      .write_enable (producer_slot_write),
      .write_address(write_index),
      .write_data   (write_entry),
      .write_mask   ('1)
  );

  // Match the read against this cycle's write, the due read before it and the clear
  assign read_hits_write = producer_slot_write && (producer_slot_channel == consumer_slot_channel);
  assign read_hits_due = due_s1 && (read_channel_s1 == consumer_slot_channel);
  assign read_hits_clear = ingress_ctx_clear.valid
      && (ingress_ctx_clear.channel == consumer_slot_channel);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_pending_s1 <= 1'b0;
      forward_hit_s1 <= 1'b0;
    end else begin
      read_s1 <= consumer_slot_read;
      if (consumer_slot_read) begin
        read_pending_s1 <= (read_hits_write || (pending[read_index] && !read_hits_due))
            && !read_hits_clear;
        forward_hit_s1 <= read_hits_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (consumer_slot_read) begin
      read_channel_s1 <= consumer_slot_channel;
      read_count_s1   <= consumer_slot_count;
    end
    if (consumer_slot_read && read_hits_write) begin
      forward_entry_s1 <= write_entry;
    end
  end

  // Compare the stored apply count
  assign read_entry_s1 = forward_hit_s1 ? forward_entry_s1 : ram_entry_s1;
  assign due_s1 = read_s1 && read_pending_s1 && (read_entry_s1.apply_count == read_count_s1);
  assign slot_consumer_due = due_s1;
  assign slot_consumer_value = read_entry_s1.value & {WIDTH{due_s1}};

  // Retire the due value, set new writes, then apply the clear
  always_comb begin
    pending_next = pending;
    if (due_s1) begin
      pending_next[read_channel_s1[INDEX_WIDTH-1:0]] = 1'b0;
    end
    if (producer_slot_write) begin
      pending_next[write_index] = 1'b1;
    end
    if (ingress_ctx_clear.valid) begin
      pending_next[clear_index] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (due_s1 || producer_slot_write || ingress_ctx_clear.valid) begin
      pending <= pending_next;
    end
  end

endmodule
