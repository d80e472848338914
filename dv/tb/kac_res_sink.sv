// Result bus sink

module kac_res_sink (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    output logic ready_o
);

  typedef enum int {
    SinkAlways,
    SinkRandom,
    SinkLongStalls
  } sink_mode_e;

  // Back-pressure settings
  sink_mode_e mode = SinkRandom;
  int ready_pct = 60;
  int stall_min = 200;
  int stall_max = 600;
  int burst_max = 40;

  logic ready_q = 1'b0;
  int remaining = 0;

  assign ready_o = ready_q;

  // Draw the next cycle's ready
  always @(posedge clk_i) begin
    case (mode)
      SinkAlways: ready_q <= 1'b1;
      SinkRandom: ready_q <= $urandom_range(99, 0) < ready_pct;
      default: begin
        if (remaining > 0) begin
          remaining <= remaining - 1;
        end else if (ready_q) begin
          ready_q   <= 1'b0;
          remaining <= $urandom_range(stall_max, stall_min);
        end else begin
          ready_q   <= 1'b1;
          remaining <= $urandom_range(burst_max, 1);
        end
      end
    endcase
  end

endmodule
