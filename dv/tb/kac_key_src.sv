// Key bus source

module kac_key_src
  import kac_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic              valid_o,
    input  logic              ready_i,
    output logic [TableW-1:0] table_o,
    output logic [  TagW-1:0] tag_o,
    output logic [  KeyW-1:0] key_o,
    output int                index_o
);

  // Stall settings
  int stall_pct = 0;
  int stall_max = 6;

  // Keys cut off by reset
  int aborted = 0;

  logic [TagW-1:0] tag_next = '0;
  logic valid_q = 1'b0;
  logic [TableW-1:0] table_q = '0;
  logic [TagW-1:0] tag_q = '0;
  logic [KeyW-1:0] key_q = '0;
  int index_q = -1;

  assign valid_o = valid_q;
  assign table_o = table_q;
  assign tag_o   = tag_q;
  assign key_o   = key_q;
  assign index_o = index_q;

  // Drive at the falling edge, so the block samples a settled bus
  realtime drive_time = -1.0;

  // Offer one key until it is taken
  task automatic send_raw(input logic [TableW-1:0] table_id, input logic [KeyW-1:0] key,
                          input int index);
    if (stall_pct > 0 && $urandom_range(99, 0) < stall_pct) begin
      repeat ($urandom_range(stall_max, 1)) @(negedge clk_i);
    end else if ($realtime != drive_time) begin
      @(negedge clk_i);
    end
    valid_q = 1'b1;
    table_q = table_id;
    tag_q   = tag_next;
    key_q   = key;
    index_q = index;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        valid_q = 1'b0;
        aborted++;
        return;
      end
      if (ready_i) break;
    end
    tag_next++;
    @(negedge clk_i);
    valid_q = 1'b0;
    drive_time = $realtime;
  endtask

endmodule
