// Flow table key intake and hash

`include "kac_assert.svh"

module kac_flow_front
  import kac_pkg::*;
  import kac_flow_pkg::*;
#(
    parameter int unsigned Buckets = FlowBucketsFull
) (
    input logic clk_i,
    input logic rst_ni,

    // Key bus
    input  logic       key_valid_i,
    output logic       key_ready_o,
    input  kac_table_t key_table_i,
    input  kac_tag_t   key_tag_i,
    input  kac_key_t   key_i,

    // Settings and state of the block
    input kac_flow_cfg_t cfg_i,
    input logic          init_done_i,
    input logic          room_i,

    // Read request to the flow memory
    output logic                 req_valid_o,
    input  logic                 req_ready_i,
    output kac_flow_lookup_req_t req_o
);

  localparam int unsigned BucketBits = $clog2(Buckets);
  localparam logic [CrcW-1:0] LowMask = ~({CrcW{1'b1}} << BucketBits);
  localparam logic [CrcW-1:0] HighMask = ~({CrcW{1'b1}} >> BucketBits);

  // Stage A, the key as accepted
  logic                            accept_valid_q;
  kac_table_t                      accept_table_q;
  kac_tag_t                        accept_tag_q;
  kac_key_t                        accept_key_q;

  // Stage H, masking and hash
  kac_key_type_e                   key_type;
  kac_key_t                        masked_key;
  kac_flow_msg_t                   message;
  logic                 [CrcW-1:0] crc;
  kac_flow_lookup_req_t            hash_req;

  // Stage R, the read request
  logic                            request_valid_q;
  kac_flow_lookup_req_t            request_q;

  logic                            key_fire;
  logic                            req_fire;
  logic                            request_free;
  logic                            accept_move;
  logic                            accept_free;
  logic                            accept_clk;
  logic                            request_clk;

  // Advance each stage when the next one moves or is empty
  assign req_valid_o = request_valid_q && room_i;
  assign req_fire = req_valid_o && req_ready_i;
  assign request_free = !request_valid_q || req_fire;
  assign accept_move = accept_valid_q && request_free;
  assign accept_free = !accept_valid_q || request_free;

  // Hold keys off until the init sweep has emptied the table
  assign key_ready_o = init_done_i && accept_free;
  assign key_fire = key_valid_i && key_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_valid_q  <= 1'b0;
      request_valid_q <= 1'b0;
    end else begin
      if (accept_free) begin
        accept_valid_q <= key_fire;
      end
      if (request_free) begin
        request_valid_q <= accept_valid_q;
      end
    end
  end

  // Register the accepted key
  kac_clkgate u_accept_gate (
      .clk_i(clk_i),
      .en_i (key_fire),
      .clk_o(accept_clk)
  );

  always_ff @(posedge accept_clk) begin
    accept_table_q <= key_table_i;
    accept_tag_q   <= key_tag_i;
    accept_key_q   <= key_i;
  end

  // Mask with the key type in force now
  assign key_type = cfg_i[accept_table_q].key_type;
  assign masked_key = flow_mask_key(accept_key_q, key_type);
  assign message = flow_message(accept_table_q, masked_key);

  // Hash the message, keeping only the bucket bits
  kac_crc32 #(
      .MsgBytes(FlowMsgBytes),
      .OutMask (LowMask | HighMask)
  ) u_crc (
      .msg_i(message),
      .crc_o(crc)
  );

  assign hash_req.lookup.tag = accept_tag_q;
  assign hash_req.lookup.table_id = accept_table_q;
  assign hash_req.lookup.key = masked_key;
  assign hash_req.bucket = flow_buckets(crc, BucketBits);

  // Register the masked lookup and its buckets
  kac_clkgate u_request_gate (
      .clk_i(clk_i),
      .en_i (accept_move),
      .clk_o(request_clk)
  );

  always_ff @(posedge request_clk) begin
    request_q <= hash_req;
  end

  assign req_o = request_q;

`ifndef SYNTHESIS
  logic bucket_in_range;

  assign bucket_in_range = (32'(request_q.bucket[0]) < Buckets)
      && (32'(request_q.bucket[1]) < Buckets);

  // Intake
  `KAC_ASSERT(front_key_after_init, key_ready_o |-> init_done_i)
  `KAC_ASSERT_KNOWN(front_key_ready_known, key_ready_o)
  `KAC_ASSERT_KNOWN(front_req_valid_known, req_valid_o)

  // Request, held until taken because room falls only after a grant
  `KAC_ASSERT(front_req_bucket_range, request_valid_q |-> bucket_in_range)
  `KAC_ASSERT_HANDSHAKE(front_req, req_valid_o, req_ready_i, req_o)

  // Stages never drop or repeat a key
  `KAC_ASSERT(front_accept_held, accept_valid_q && !request_free |=> accept_valid_q)
  `KAC_ASSERT(front_accept_moves, accept_move |=> request_valid_q)
  `KAC_ASSERT(front_request_held, request_valid_q && !req_fire |=> request_valid_q)
  `KAC_ASSERT(front_request_stable, request_valid_q && !req_fire |=> $stable(request_q))

  `KAC_COVER(front_full_rate, key_fire ##1 key_fire ##1 key_fire ##1 key_fire)
  `KAC_COVER(front_full_stall, accept_valid_q && request_valid_q && !req_fire && key_valid_i)
  `KAC_COVER(front_room_wait, request_valid_q && !room_i)
`endif

endmodule
