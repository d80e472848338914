// LPM key source

module kac_lpm_key_src
  import kac_lpm_pkg::*;
  import kac_lpm_ref_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic                 valid_o,
    input  logic                 ready_i,
    output logic [LpmTableW-1:0] table_o,
    output logic [  LpmTagW-1:0] tag_o,
    output logic [ LpmAddrW-1:0] addr_o,
    output int                   index_o
);

  // Stall settings
  int stall_pct = 0;
  int stall_max = 6;

  // Keys cut off by reset, keys sent, and resets seen
  int aborted = 0;
  int sent = 0;
  int resets = 0;

  always @(negedge rst_ni) resets++;

  logic valid_q = 1'b0;
  logic [LpmTableW-1:0] table_q = '0;
  logic [LpmTagW-1:0] tag_q = '0;
  logic [LpmAddrW-1:0] addr_q = '0;
  int index_q = -1;

  assign valid_o = valid_q;
  assign table_o = table_q;
  assign tag_o   = tag_q;
  assign addr_o  = addr_q;
  assign index_o = index_q;

  // Drive at the falling edge, so the block samples a settled bus
  realtime drive_time = -1.0;

  // Offer one key until it is taken. Tags are random, so a result returned for the wrong key
  // shows up as a tag mismatch.
  task automatic send_raw(input logic [LpmTableW-1:0] table_id, input logic [LpmAddrW-1:0] addr,
                          input int index);
    int reset_mark;
    reset_mark = resets;
    if (stall_pct > 0 && $urandom_range(99, 0) < stall_pct) begin
      repeat ($urandom_range(stall_max, 1)) @(negedge clk_i);
    end else if ($realtime != drive_time) begin
      @(negedge clk_i);
    end

    // Drop a key whose stall ran into a reset
    if (resets != reset_mark) begin
      aborted++;
      drive_time = -1.0;
      return;
    end
    valid_q = 1'b1;
    table_q = table_id;
    tag_q   = LpmTagW'($urandom);
    addr_q  = addr;
    index_q = index;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        valid_q = 1'b0;
        aborted++;
        drive_time = -1.0;
        return;
      end
      if (ready_i) break;
    end
    sent++;
    @(negedge clk_i);
    valid_q = 1'b0;
    drive_time = $realtime;
  endtask

  task automatic send(input int index);
    send_raw(keys[index].table_id, keys[index].addr, index);
  endtask

endmodule
