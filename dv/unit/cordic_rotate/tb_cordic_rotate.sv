// Rotation CORDIC unit testbench
module tb_cordic_rotate;
  import jd_pkg::*;

  localparam int ITERATIONS = 14;
  localparam int LATENCY = 7;
  localparam int IMAGE_STAGE = LATENCY - 1;
  localparam int IMAGE_WIDTH = IQ_CORDIC_WIDTH;
  localparam int GUARD_BITS = 5;
  localparam int SWEEP_LENGTH = 8192;
  localparam int RANDOM_COUNT = 20000;
  localparam int MINIMUM_TIES = 20;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam real TWO_PI = 6.283185307179586;

  typedef logic signed [IMAGE_WIDTH-1:0] image_word_t;

  typedef struct {
    longint                cycle;
    phase_t                phase;
    complex_t              symbol;
    image_word_t           image_x;
    image_word_t           image_y;
    logic [1:0]            quadrant;
    logic [ITERATIONS-1:0] directions;
    complex_t              expected;
  } expect_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  phase_t in_phase;
  complex_t in_symbol;
  complex_t out_symbol;
  logic [1:0] out_quadrant;
  logic [ITERATIONS-1:0] out_directions;
  image_word_t in_image_x;
  image_word_t in_image_y;

  longint cycle;
  int checks;
  int errors;
  int ties;
  int images;
  logic [1:0] model_quadrant;
  logic [ITERATIONS-1:0] model_directions;
  longint angles[ITERATIONS];
  expect_t expect_queue[$];

  jd_cordic_rotate u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .loop_cordic_valid_s3       (in_valid),
      .loop_cordic_phase_s3       (in_phase),
      .loop_cordic_symbol_s3      (in_symbol),
      .cordic_correct_quadrant_s3 (out_quadrant),
      .cordic_correct_direction   (out_directions),
      .correct_cordic_image_x_s9  (in_image_x),
      .correct_cordic_image_y_s9  (in_image_y),
      .cordic_derotator_symbol_s10(out_symbol)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Count a check and report a failure
  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Build the angle table from its definition, round(a) = floor(a + 1/2)
  function automatic void build_angles();
    for (int i = 0; i < ITERATIONS; i++) begin
      angles[i] = longint'($floor($atan(2.0 ** (-i)) * 16777216.0 / TWO_PI + 0.5));
    end
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Rotate by the phase in exact arithmetic and take the image words off
  function automatic complex_t rotate(input phase_t phase, input complex_t symbol,
                                      input image_word_t image_x, input image_word_t image_y);
    longint x;
    longint y;
    longint z;
    longint next_x;
    longint next_y;
    longint direction;
    int quadrant;
    complex_t result;
    quadrant = (int'(phase[23:22]) + int'(phase[21])) % 4;
    model_quadrant = 2'(quadrant);
    z = longint'($signed(phase[21:0]));
    case (quadrant)
      0: begin
        x = longint'(symbol.i) * 32;
        y = longint'(symbol.q) * 32;
      end
      1: begin
        x = longint'(symbol.q) * 32;
        y = -longint'(symbol.i) * 32 - 1;
      end
      2: begin
        x = -longint'(symbol.i) * 32 - 1;
        y = -longint'(symbol.q) * 32 - 1;
      end
      default: begin
        x = -longint'(symbol.q) * 32 - 1;
        y = longint'(symbol.i) * 32;
      end
    endcase
    for (int i = 0; i < ITERATIONS; i++) begin
      // Count the residuals that sit exactly on the direction boundary
      if (z == 0 && i > 0) begin
        ties++;
      end
      direction = (z >= 0) ? 1 : -1;
      model_directions[i] = (z >= 0);
      next_x = x + direction * (y >>> i);
      next_y = y - direction * (x >>> i);
      z = z - direction * angles[i];
      x = next_x;
      y = next_y;
    end
    x = x - longint'(image_x);
    y = y + longint'(image_y);
    result.i = signal_t'(clamp((x + 16) >>> GUARD_BITS, -32768, 32767));
    result.q = signal_t'(clamp((y + 16) >>> GUARD_BITS, -32768, 32767));
    return result;
  endfunction

  // Present one symbol with its image words and queue its expected rotation
  task automatic send_image(input phase_t phase, input complex_t symbol, input image_word_t image_x,
                            input image_word_t image_y);
    expect_t item;
    in_valid  <= 1'b1;
    in_phase  <= phase;
    in_symbol <= symbol;
    // Stamp the due cycle once the count has moved
    @(negedge clk);
    item.cycle = cycle + LATENCY;
    item.phase = phase;
    item.symbol = symbol;
    item.image_x = image_x;
    item.image_y = image_y;
    item.expected = rotate(phase, symbol, image_x, image_y);
    item.quadrant = model_quadrant;
    item.directions = model_directions;
    expect_queue.push_back(item);
    @(posedge clk);
  endtask

  task automatic send(input phase_t phase, input complex_t symbol);
    send_image(phase, symbol, '0, '0);
  endtask

  // Drop valid and scramble the idle inputs
  task automatic idle(input int count);
    in_valid  <= 1'b0;
    in_phase  <= phase_t'($urandom);
    in_symbol <= complex_t'($urandom);
    repeat (count) @(posedge clk);
  endtask

  function automatic complex_t random_symbol();
    complex_t symbol;
    symbol.i = signal_t'($urandom);
    symbol.q = signal_t'($urandom);
    return symbol;
  endfunction

  // Count cycles, compare each output in its due cycle and the turns of every stage
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
    in_image_x <= image_word_t'($urandom);
    in_image_y <= image_word_t'($urandom);
    foreach (expect_queue[index]) begin
      automatic int stage = int'(cycle - (expect_queue[index].cycle - LATENCY));
      if (stage == 0) begin
        check(out_quadrant == expect_queue[index].quadrant, $sformatf(
              "quadrant %0d for phase %0d, expected %0d",
              out_quadrant,
              expect_queue[index].phase,
              expect_queue[index].quadrant
              ));
      end
      if (stage >= 0 && stage < ITERATIONS / 2) begin
        check(out_directions[2*stage+:2] == expect_queue[index].directions[2*stage+:2], $sformatf(
              "turns %b in stage %0d for phase %0d, expected %b",
              out_directions[2*stage+:2],
              stage,
              expect_queue[index].phase,
              expect_queue[index].directions[2*stage+:2]
              ));
      end
      // Present the image words in the cycle of the last stage
      if (stage == IMAGE_STAGE - 1) begin
        in_image_x <= expect_queue[index].image_x;
        in_image_y <= expect_queue[index].image_y;
      end
    end
    if (expect_queue.size() > 0 && expect_queue[0].cycle == cycle) begin
      expect_t item;
      item = expect_queue.pop_front();
      check(out_symbol == item.expected, $sformatf(
            "rotation of (%0d, %0d) by phase %0d gives (%0d, %0d), expected (%0d, %0d)",
            item.symbol.i,
            item.symbol.q,
            item.phase,
            out_symbol.i,
            out_symbol.q,
            item.expected.i,
            item.expected.q
            ));
    end
  end

  initial begin
    complex_t symbol;
    phase_t   start;
    cycle  = 0;
    checks = 0;
    errors = 0;
    ties   = 0;
    images = 0;
    build_angles();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_phase = '0;
    in_symbol = '0;
    idle(5);
    rst_n <= 1'b1;
    idle(3);

    // Sweep consecutive phases across each 45-degree residual edge
    $display("tb_cordic_rotate: consecutive phases at each residual edge");
    symbol.i = 16'sd23170;
    symbol.q = -16'sd9000;
    for (int edge_index = 0; edge_index < 4; edge_index++) begin
      start = phase_t'(edge_index * (1 << 22) + (1 << 21) - SWEEP_LENGTH / 2);
      for (int k = 0; k < SWEEP_LENGTH; k++) begin
        send(start + phase_t'(k), symbol);
      end
    end

    // Sweep small residual angles around each quadrant
    $display("tb_cordic_rotate: consecutive phases at each quadrant");
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      symbol.i = -16'sd30000;
      symbol.q = 16'sd12345;
      start = phase_t'(quadrant * (1 << 22) - SWEEP_LENGTH / 2);
      for (int k = 0; k < SWEEP_LENGTH; k++) begin
        send(start + phase_t'(k), symbol);
      end
    end

    // Rotate random vectors, with gaps between some of them
    $display("tb_cordic_rotate: %0d random phases and vectors", RANDOM_COUNT);
    for (int k = 0; k < RANDOM_COUNT; k++) begin
      send(phase_t'($urandom), random_symbol());
      if ($urandom_range(3) == 0) begin
        idle(1 + int'($urandom_range(7)));
      end
    end

    // Take random image words off random rotations, some of them at full scale
    $display("tb_cordic_rotate: %0d random rotations with image words", RANDOM_COUNT);
    for (int k = 0; k < RANDOM_COUNT; k++) begin
      image_word_t image_x;
      image_word_t image_y;
      image_x = image_word_t'($urandom);
      image_y = image_word_t'($urandom);
      if ($urandom_range(7) == 0) begin
        image_x = $urandom_range(1) ?
            {1'b0, {(IMAGE_WIDTH - 1) {1'b1}}} : {1'b1, {(IMAGE_WIDTH - 1) {1'b0}}};
        image_y = $urandom_range(1) ?
            {1'b0, {(IMAGE_WIDTH - 1) {1'b1}}} : {1'b1, {(IMAGE_WIDTH - 1) {1'b0}}};
      end
      send_image(phase_t'($urandom), random_symbol(), image_x, image_y);
      images++;
      if ($urandom_range(3) == 0) begin
        idle(1 + int'($urandom_range(7)));
      end
    end

    // Hit the clamps with the largest vectors
    $display("tb_cordic_rotate: saturation at the corners");
    for (int k = 0; k < 256; k++) begin
      symbol.i = (k % 2 == 0) ? 16'sh7fff : 16'sh8000;
      symbol.q = (k % 4 < 2) ? 16'sh7fff : 16'sh8000;
      send(phase_t'(k * 65536), symbol);
    end

    idle(LATENCY + 4);
    check(expect_queue.size() == 0, $sformatf("%0d outputs never compared", expect_queue.size()));
    check(ties >= MINIMUM_TIES, $sformatf("only %0d residuals met the direction boundary", ties));
    $display(
        "tb_cordic_rotate: %0d residuals on the direction boundary, %0d rotations with image words",
        ties, images);
    $display("tb_cordic_rotate: %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
