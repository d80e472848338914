// Parallel CRC-32

`include "kac_assert.svh"

module kac_crc32
  import kac_pkg::*;
#(
    parameter  int unsigned            MsgBytes = 6,
    parameter  logic        [CrcW-1:0] OutMask  = '1,
    localparam int unsigned            MsgW     = 8 * MsgBytes
) (
    input  logic [MsgW-1:0] msg_i,
    output logic [CrcW-1:0] crc_o
);

  // Message bit consumed at a given step, bytes MSB first and bits LSB first
  function automatic int unsigned msg_bit(int unsigned step);
    return MsgW - 8 * ((step >> 3) + 1) + (step & 7);
  endfunction

  // Run the shift register symbolically, one message bit per step
  function automatic logic [CrcW-1:0][MsgW-1:0] crc_taps();
    logic [CrcW-1:0][MsgW-1:0] state;
    logic [MsgW-1:0] feedback;
    state = '0;
    for (int unsigned step = 0; step < MsgW; step++) begin
      feedback = state[0];
      feedback[msg_bit(step)] = ~feedback[msg_bit(step)];
      for (int unsigned pos = 0; pos < CrcW; pos++) begin
        state[pos] = (pos + 1 < CrcW) ? state[pos+1] : '0;
        if (CrcPoly[pos]) begin
          state[pos] = state[pos] ^ feedback;
        end
      end
    end
    return state;
  endfunction

  // Run the all-ones preset through a zero message and invert
  function automatic logic [CrcW-1:0] crc_seed();
    logic [CrcW-1:0] state;
    state = '1;
    for (int unsigned step = 0; step < MsgW; step++) begin
      state = (state >> 1) ^ (state[0] ? CrcPoly : '0);
    end
    return ~state;
  endfunction

  localparam logic [CrcW-1:0][MsgW-1:0] Taps = crc_taps();
  localparam logic [CrcW-1:0] Seed = crc_seed();

  // Reduce each output bit as a balanced XOR tree, leaving bits nobody reads at zero
  for (genvar pos = 0; pos < CrcW; pos++) begin : g_bit
    if (OutMask[pos]) begin : g_used
      assign crc_o[pos] = Seed[pos] ^ (^(msg_i & Taps[pos]));
    end else begin : g_unused
      assign crc_o[pos] = 1'b0;
    end
  end

  `KAC_STATIC_ASSERT(crc_message_bytes, MsgBytes >= 1)

endmodule
