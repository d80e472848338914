// Reorder buffer unit testbench

module tb_kac_rob;
  import kac_pkg::*;

  localparam int unsigned ClockHalf = 5;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ResetCycle = 15000;
  localparam int unsigned DrainLimit = 400;
  localparam int unsigned MinCollisions = 50;

  // Expected contents of one taken slot
  typedef struct {
    kac_slot_t   slot;
    kac_tag_t    tag;
    kac_epoch_t  epoch;
    bit          written;
    kac_result_t result;
  } slot_rec_t;

  logic           clk;
  logic           rst_n;
  kac_rob_alloc_t alloc;
  kac_epoch_t     commit_epoch;
  logic           slot_avail;
  kac_slot_t      slot_tail;
  kac_rob_wr_t    wr;
  logic           res_valid;
  logic           res_ready;
  kac_tag_t       res_tag;
  kac_result_t    res;
  kac_epoch_t     drain_epoch;

  kac_rob u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_i       (alloc),
      .commit_epoch_i(commit_epoch),
      .slot_avail_o  (slot_avail),
      .slot_tail_o   (slot_tail),
      .wr_i          (wr),
      .res_valid_o   (res_valid),
      .res_ready_i   (res_ready),
      .res_tag_o     (res_tag),
      .res_o         (res),
      .drain_epoch_o (drain_epoch)
  );

  // Scoreboard
  slot_rec_t taken[$];
  int unsigned tail;
  int fetched_slot;
  longint cycle;
  int unsigned returned;

  // Collision counts
  int unsigned fetch_writes;
  int unsigned arrive_writes;
  int unsigned refill_allocs;
  int unsigned refill_allocs_single;
  int unsigned full_cycles;
  logic [NumSlots-1:0] fetch_heads;
  logic [NumSlots-1:0] arrive_heads;
  logic [NumSlots-1:0] refill_heads;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  task automatic fail(input string reason);
    $display("FAIL tb_kac_rob: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic kac_result_t random_result();
    return kac_result_t'({$urandom(), $urandom()});
  endfunction

  // Drive the allocation, the write at queue position write_pos and ready for one cycle
  task automatic set_inputs(input bit do_alloc, input int write_pos, input bit ready);
    alloc = '0;
    wr = '0;
    if (do_alloc) begin
      if (taken.size() >= NumSlots) fail("test allocated into a full buffer");
      alloc.valid = 1'b1;
      alloc.tag   = kac_tag_t'($urandom());
    end
    if (write_pos >= 0) begin
      if (write_pos >= taken.size() || taken[write_pos].written) begin
        fail($sformatf("test wrote position %0d, which is not an open slot", write_pos));
      end
      wr.valid  = 1'b1;
      wr.slot   = taken[write_pos].slot;
      wr.result = random_result();
    end
    res_ready = ready;
    if ($urandom_range(99) < 30) begin
      commit_epoch = commit_epoch + kac_epoch_t'($urandom_range(1, 3));
    end
  endtask

  // Compare the outputs with the scoreboard before the clock edge
  task automatic check_outputs();
    bit expect_valid;
    expect_valid = taken.size() != 0 && taken[0].written;
    if (res_valid !== expect_valid) begin
      fail($sformatf(
           "cycle %0d: res_valid_o %b, expected %b with %0d slots taken",
           cycle,
           res_valid,
           expect_valid,
           taken.size()
           ));
    end
    if (slot_avail !== (taken.size() < NumSlots)) begin
      fail($sformatf(
           "cycle %0d: slot_avail_o %b with %0d slots taken", cycle, slot_avail, taken.size()));
    end
    if (slot_tail !== kac_slot_t'(tail)) begin
      fail($sformatf("cycle %0d: slot_tail_o %0d, expected %0d", cycle, slot_tail, tail));
    end
    if (taken.size() == 0 && drain_epoch !== commit_epoch) begin
      fail($sformatf(
           "cycle %0d: idle drain epoch %h, expected the commit epoch %h",
           cycle,
           drain_epoch,
           commit_epoch
           ));
    end
    if (taken.size() != 0 && drain_epoch !== taken[0].epoch) begin
      fail($sformatf(
           "cycle %0d: drain epoch %h, expected %h of slot %0d",
           cycle,
           drain_epoch,
           taken[0].epoch,
           taken[0].slot
           ));
    end
    if (expect_valid && res_tag !== taken[0].tag) begin
      fail($sformatf(
           "cycle %0d: slot %0d left with tag %h, expected %h",
           cycle,
           taken[0].slot,
           res_tag,
           taken[0].tag
           ));
    end
    if (expect_valid && res !== taken[0].result) begin
      fail($sformatf(
           "cycle %0d: slot %0d left with result %h, expected %h",
           cycle,
           taken[0].slot,
           res,
           taken[0].result
           ));
    end
  endtask

  // Count the refill collisions that the inputs of this cycle force
  task automatic classify(input bit pop);
    bit fetch;
    fetch = pop && taken.size() > 2;
    if (fetch && wr.valid && wr.slot == taken[2].slot) begin
      fetch_writes++;
      fetch_heads[taken[0].slot] = 1'b1;
    end
    if (fetched_slot >= 0 && wr.valid && wr.slot == kac_slot_t'(fetched_slot)) begin
      arrive_writes++;
      arrive_heads[taken[0].slot] = 1'b1;
    end
    if (pop && alloc.valid && taken.size() == 2) begin
      refill_allocs++;
      refill_heads[taken[0].slot] = 1'b1;
    end
    if (pop && alloc.valid && taken.size() == 1) begin
      refill_allocs_single++;
    end
    if (taken.size() == NumSlots) begin
      full_cycles++;
    end
    fetched_slot = fetch ? int'(taken[2].slot) : -1;
  endtask

  // Run one clock cycle with the inputs already set, then update the scoreboard
  task automatic step();
    bit pop;
    #1;
    check_outputs();
    pop = res_valid && res_ready;
    classify(pop);
    @(posedge clk);
    if (pop) begin
      void'(taken.pop_front());
      returned++;
    end
    if (wr.valid) begin
      foreach (taken[position]) begin
        if (taken[position].slot == wr.slot) begin
          taken[position].written = 1'b1;
          taken[position].result  = wr.result;
        end
      end
    end
    if (alloc.valid) begin
      taken.push_back('{slot: kac_slot_t'(tail), tag: alloc.tag, epoch: commit_epoch,
                      written: 1'b0, result: '0});
      tail = (tail + 1) % NumSlots;
    end
    @(negedge clk);
    cycle++;
  endtask

  // Reset the block and the scoreboard
  task automatic apply_reset();
    #2;
    rst_n = 1'b0;
    alloc = '0;
    wr = '0;
    res_ready = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (res_valid !== 1'b0) fail("res_valid_o high in reset");
    end
    rst_n = 1'b1;
    taken.delete();
    tail = 0;
    fetched_slot = -1;
  endtask

  // Position of an open slot, or -1
  function automatic int open_slot(input int position);
    if (position < taken.size() && !taken[position].written) return position;
    return -1;
  endfunction

  function automatic int random_open_slot();
    int candidates[$];
    foreach (taken[position]) begin
      if (!taken[position].written) candidates.push_back(position);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Allocate without writes until count slots are taken
  task automatic fill_to(input int unsigned count);
    while (taken.size() < count) begin
      set_inputs(1'b1, -1, 1'b0);
      step();
    end
  endtask

  // Write open slots in random order while results drain
  task automatic drain();
    int unsigned cycles;
    cycles = 0;
    while (taken.size() != 0) begin
      set_inputs(1'b0, random_open_slot(), 1'b1);
      step();
      cycles++;
      if (cycles > DrainLimit) fail($sformatf("%0d slots never left", taken.size()));
    end
    set_inputs(1'b0, -1, 1'b1);
    step();
  endtask

  // Head leaves while the slot two behind it is written
  task automatic fetch_write_case(input int unsigned depth, input bit with_alloc,
                                  input bit second_written);
    fill_to(depth);
    set_inputs(1'b0, 0, 1'b0);
    step();
    if (second_written) begin
      set_inputs(1'b0, 1, 1'b0);
      step();
    end
    set_inputs(with_alloc, 2, 1'b1);
    step();
    drain();
  endtask

  // Head leaves, and the fetched slot is written when its read data return
  task automatic arrive_write_case(input int unsigned depth, input bit pop_again,
                                   input bit with_alloc);
    fill_to(depth);
    set_inputs(1'b0, 0, 1'b0);
    step();
    if (pop_again) begin
      set_inputs(1'b0, 1, 1'b0);
      step();
    end
    set_inputs(with_alloc, open_slot(3), 1'b1);
    step();
    set_inputs(1'b0, 1, pop_again);
    step();
    drain();
  endtask

  // Allocate into the cache while the head leaves, then write the new slot after a delay
  task automatic refill_alloc_case(input int unsigned depth, input int unsigned delay);
    fill_to(depth);
    set_inputs(1'b0, 0, 1'b0);
    step();
    set_inputs(1'b1, -1, 1'b1);
    step();
    repeat (delay) begin
      set_inputs(1'b0, -1, 1'b0);
      step();
    end
    set_inputs(1'b0, taken.size() - 1, 1'b0);
    step();
    drain();
  endtask

  // Empty the buffer and move its head to the given slot
  task automatic move_head(input int unsigned slot);
    drain();
    fill_to((slot + NumSlots - tail) % NumSlots);
    drain();
  endtask

  // Start every directed case at every head position
  task automatic directed();
    for (int unsigned round = 0; round < NumSlots; round++) begin
      move_head(round);
      fetch_write_case(3 + round % 4, round[0], round[1]);
      move_head(round);
      arrive_write_case(3 + round % 3, round[0], round[1]);
      move_head(round);
      refill_alloc_case(2, round % 3);
      move_head(round);
      refill_alloc_case(1, round % 2);
      if (round % 8 == 0) begin
        $display("[%0d] directed round %0d: %0d fetch writes, %0d return writes, %0d refills",
                 cycle, round, fetch_writes, arrive_writes, refill_allocs);
      end
    end
  endtask

  // Random traffic that favours the slots next to the head
  task automatic random_traffic(input int unsigned cycles);
    int unsigned alloc_pct;
    int unsigned ready_pct;
    int write_pos;
    alloc_pct = 60;
    ready_pct = 70;
    for (int unsigned index = 0; index < cycles; index++) begin
      if (index % 2000 == 0) begin
        alloc_pct = $urandom_range(30, 90);
        ready_pct = ($urandom_range(99) < 20) ? 5 : $urandom_range(40, 100);
      end
      if (index == ResetCycle) begin
        apply_reset();
        $display("[%0d] reset in mid-traffic", cycle);
        set_inputs(1'b1, -1, 1'b1);
        step();
        if (taken.size() != 1) fail("no slot taken in the first cycle after reset");
      end
      write_pos = -1;
      if ($urandom_range(99) < 75) begin
        unique case ($urandom_range(
            3
        ))
          0: write_pos = open_slot(2);
          1: write_pos = open_slot(1);
          default: write_pos = random_open_slot();
        endcase
      end
      set_inputs(taken.size() < NumSlots && $urandom_range(99) < alloc_pct, write_pos,
                 $urandom_range(99) < ready_pct);
      step();
      if (index % 10000 == 9999) begin
        $display("[%0d] random cycle %0d: %0d results returned, %0d slots taken", cycle, index + 1,
                 returned, taken.size());
      end
    end
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    alloc = '0;
    wr = '0;
    res_ready = 1'b0;
    commit_epoch = kac_epoch_t'($urandom());
    cycle = 0;
    returned = 0;
    fetch_heads = '0;
    arrive_heads = '0;
    refill_heads = '0;
    tail = 0;
    fetched_slot = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("[%0d] directed refill collisions", cycle);
    directed();
    $display("[%0d] random traffic", cycle);
    random_traffic(RandomCycles);

    $display("[%0d] %0d results, %0d fetch writes, %0d return writes", cycle, returned,
             fetch_writes, arrive_writes);
    $display("[%0d] %0d refill allocations at two slots, %0d at one, %0d cycles full", cycle,
             refill_allocs, refill_allocs_single, full_cycles);
    if (fetch_writes < MinCollisions) fail("too few writes to the slot being fetched");
    if (arrive_writes < MinCollisions) fail("too few writes in the return cycle of a fetch");
    if (refill_allocs < MinCollisions) fail("too few allocations into the cache at two slots");
    if (refill_allocs_single < MinCollisions) begin
      fail("too few allocations into the cache at one slot");
    end
    if (full_cycles == 0) fail("the buffer never filled");
    $display("[%0d] head positions met: %0d fetch writes, %0d return writes, %0d refills", cycle,
             $countones(fetch_heads), $countones(arrive_heads), $countones(refill_heads));
    if (!(&fetch_heads) || !(&arrive_heads) || !(&refill_heads)) begin
      fail("a refill collision missed some head position");
    end
    $display("PASS tb_kac_rob");
    $finish;
  end

endmodule
