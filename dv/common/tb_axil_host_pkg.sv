// AXI4-Lite host settings
package tb_axil_host_pkg;

  localparam int ADDRESS_WIDTH = 14;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic string response_name(input logic [1:0] response);
    case (response)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      2'b11:   return "DECERR";
      default: return "unknown";
    endcase
  endfunction

  // Step a xorshift64 generator, which never leaves a nonzero state
  function automatic longint unsigned next_random(input longint unsigned state);
    longint unsigned value;
    value = state == 0 ? 64'h9E37_79B9_7F4A_7C15 : state;
    value ^= value << 13;
    value ^= value >> 7;
    value ^= value << 17;
    return value;
  endfunction

  // Spread a seed so that neighbouring seeds give unrelated streams
  function automatic longint unsigned seed_state(input longint unsigned seed);
    longint unsigned value;
    value = seed * 64'h9E37_79B9_7F4A_7C15 + 64'hD1B5_4A32_D192_ED03;
    value ^= value >> 31;
    return next_random(value);
  endfunction

endpackage
