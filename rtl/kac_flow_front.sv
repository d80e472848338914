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

  // Masking and hash of the key offered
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
  logic                            request_clk;

  // Take a key when the request stage is empty or moves on
  assign req_valid_o = request_valid_q && room_i;
  assign req_fire = req_valid_o && req_ready_i;
  assign request_free = !request_valid_q || req_fire;

  // Hold keys off until the init sweep has emptied the table
  assign key_ready_o = init_done_i && request_free;
  assign key_fire = key_valid_i && key_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (request_free) begin
      request_valid_q <= key_fire;
    end
  end

  // Mask the key with the key type in force at its acceptance
  assign key_type = cfg_i[key_table_i].key_type;
  assign masked_key = flow_mask_key(key_i, key_type);
  assign message = flow_message(key_table_i, masked_key);

  // Hash the message, keeping only the bucket bits
  kac_crc32 #(
      .MsgBytes(FlowMsgBytes),
      .OutMask (LowMask | HighMask)
  ) u_crc (
      .msg_i(message),
      .crc_o(crc)
  );

  assign hash_req.lookup.tag = key_tag_i;
  assign hash_req.lookup.table_id = key_table_i;
  assign hash_req.lookup.key = masked_key;
  assign hash_req.bucket = flow_buckets(crc, BucketBits);

  // Register the masked lookup and its buckets
  kac_clkgate u_request_gate (
      .clk_i(clk_i),
      .en_i (key_fire),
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

  // The stage never drops or repeats a key
  `KAC_ASSERT(front_key_taken, key_fire |=> request_valid_q && request_q == $past(hash_req))
  `KAC_ASSERT(front_request_held, request_valid_q && !req_fire |=> request_valid_q)
  `KAC_ASSERT(front_request_stable, request_valid_q && !req_fire |=> $stable(request_q))
  `KAC_ASSERT(front_request_empties, req_fire && !key_fire |=> !request_valid_q)

  `KAC_COVER(front_full_rate, key_fire ##1 key_fire ##1 key_fire ##1 key_fire)
  `KAC_COVER(front_full_stall, request_valid_q && !req_fire && key_valid_i)
  `KAC_COVER(front_room_wait, request_valid_q && !room_i)
`endif

endmodule
