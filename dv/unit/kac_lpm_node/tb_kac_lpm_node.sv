// LPM compare stage unit testbench

module tb_kac_lpm_node;
  import kac_lpm_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned FullWords = 2048;
  localparam int unsigned SmallWords = 512;
  localparam int unsigned RandomReads = 20000;
  localparam int unsigned ResetRead = 10000;
  localparam int unsigned ProgressReads = 5000;
  localparam int unsigned PhaseReads = 1000;
  localparam int unsigned SliceRepeats = 4;
  localparam int unsigned PointerRepeats = 8;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned CycleLimit = 200000;
  localparam int unsigned ReportLimit = 20;

  // Node word bit positions, written out here and not taken from the package so that a
  // layout slip between the two shows up
  localparam int unsigned WordBits = 1044;
  localparam int unsigned Keys = 7;
  localparam int unsigned Slots = 8;
  localparam int unsigned KeyBits = 128;
  localparam int unsigned SlotBits = 17;
  localparam int unsigned PtrBits = 11;
  localparam int unsigned HopBits = 16;
  localparam int unsigned HitBit = 16;
  localparam int unsigned SlotLsb = 896;
  localparam int unsigned CountLsb = 1032;
  localparam int unsigned CountBits = 3;
  localparam int unsigned KindBit = 1035;
  localparam int unsigned ParityLsb = 1036;
  localparam int unsigned Slices = 8;
  localparam int unsigned TailSlice = 7;
  localparam int unsigned TailBits = KindBit - SlotLsb + 1;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [KeyBits-1:0] key_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [Keys-1:0][KeyBits-1:0] key_set_t;
  typedef logic [Slots-1:0][SlotBits-1:0] slot_set_t;

  // One cycle of stimulus, with the parity faults put into it
  typedef struct {
    kac_lpm_read_t     read;
    word_t             word;
    key_t              addr;
    logic [Slices-1:0] data_flips;
    logic [Slices-1:0] parity_flips;
  } stim_t;

  // Expected step and the facts behind it
  typedef struct {
    kac_lpm_step_t step;
    int unsigned   branch;
    bit            parity_bad;
    bit            kind_bad;
    bit            range_bad;
  } outcome_t;

  // Design under test, once at full size and once at the layout size
  logic          clk;
  logic          rst_n;
  kac_lpm_read_t read;
  kac_lpm_node_t node;
  kac_lpm_addr_t key_addr;
  kac_lpm_step_t step_full;
  kac_lpm_step_t step_small;

  // Left at its default, which must be the full 2,048 words
  kac_lpm_node u_dut_full (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .read_i    (read),
      .node_i    (node),
      .key_addr_i(key_addr),
      .step_o    (step_full)
  );

  kac_lpm_node #(
      .NodeWords(SmallWords)
  ) u_dut_small (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .read_i    (read),
      .node_i    (node),
      .key_addr_i(key_addr),
      .step_o    (step_small)
  );

  // Scoreboard
  longint       cycle;
  stim_t        pending;
  outcome_t     expect_full;
  outcome_t     expect_small;
  int unsigned  reads;
  int unsigned  steps_checked;
  int unsigned  mismatches;
  string        first_problem;
  int unsigned  gap_percent;
  bit           previous_valid;
  kac_lpm_ctx_t previous_ctx;

  // Coverage counts
  int unsigned  internal_branch    [   Slots];
  int unsigned  leaf_branch        [   Slots];
  int unsigned  count_sorted       [Keys + 1];
  int unsigned  count_unsorted     [Keys + 1];
  int unsigned  level_kind         [       2] [2];
  int unsigned  data_flip_hits     [  Slices] [2];
  int unsigned  parity_flip_hits   [  Slices] [2];
  int unsigned  ctx_seen           [  LpmCtx];
  int unsigned  leaf_hit_flag      [       2];
  int unsigned  equal_keys;
  int unsigned  addr_equal;
  int unsigned  addr_below;
  int unsigned  addr_above;
  int unsigned  addr_zero;
  int unsigned  addr_ones;
  int unsigned  parity_errors;
  int unsigned  parity_with_format;
  int unsigned  multi_slice_errors;
  int unsigned  leaf_above_last;
  int unsigned  internal_at_last;
  int unsigned  range_errors;
  int unsigned  range_other_slot;
  int unsigned  range_edge_low;
  int unsigned  range_edge_high;
  int unsigned  ctx_changes;
  int unsigned  gaps;
  int unsigned  reset_reads;
  string        missing;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  task automatic fail(input string reason);
    $display("FAIL tb_kac_lpm_node: %s", reason);
    $fatal(1, reason);
  endtask

  // Stop a hung run
  initial begin
    #(longint'(CycleLimit) * 2 * HalfPeriod);
    fail($sformatf("watchdog, the test ran past %0d cycles", CycleLimit));
  end

  // Model -----------------------------------------------------------------

  function automatic bit slice_odd(input word_t word, input int unsigned slice);
    if (slice == TailSlice) return ^word[SlotLsb+:TailBits];
    return ^word[KeyBits*slice+:KeyBits];
  endfunction

  function automatic logic [Slices-1:0] failing_slices(input word_t word);
    logic [Slices-1:0] failing;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      failing[slice] = slice_odd(word, slice) ^ word[ParityLsb+slice];
    end
    return failing;
  endfunction

  function automatic key_t key_of(input word_t word, input int unsigned index);
    return word[KeyBits*index+:KeyBits];
  endfunction

  function automatic slot_t slot_of(input word_t word, input int unsigned index);
    return word[SlotLsb+SlotBits*index+:SlotBits];
  endfunction

  function automatic int unsigned count_of(input word_t word);
    return 32'(word[CountLsb+:CountBits]);
  endfunction

  function automatic outcome_t model(input kac_lpm_read_t read_in, input word_t word,
                                     input key_t addr, input int unsigned node_words);
    outcome_t out;
    logic     leaf;
    slot_t    selected;

    out.step       = '0;
    out.branch     = 0;
    out.parity_bad = 1'b0;
    out.kind_bad   = 1'b0;
    out.range_bad  = 1'b0;
    out.step.valid = read_in.valid;
    out.step.ctx   = read_in.ctx;
    if (!read_in.valid) return out;

    // Check every slice against its parity bit
    out.parity_bad = |failing_slices(word);

    // Count the used keys not above the address
    leaf = word[KindBit];
    for (int unsigned index = 0; index < count_of(word); index++) begin
      if (key_of(word, index) <= addr) out.branch++;
    end
    selected = slot_of(word, out.branch);

    // Check the kind and the selected child pointer
    out.kind_bad = read_in.last ? !leaf : leaf;
    out.range_bad = !leaf && !read_in.last && 32'(selected[PtrBits-1:0]) >= node_words;

    // Pick the outcome, parity first
    out.step.done = 1'b1;
    if (out.parity_bad) begin
      out.step.parity_error = 1'b1;
    end else if (out.kind_bad || out.range_bad) begin
      out.step.format_error = 1'b1;
    end else if (leaf) begin
      out.step.result.hit = selected[HitBit];
      out.step.result.hop = selected[HopBits-1:0];
    end else begin
      out.step.done = 1'b0;
      out.step.next = selected[PtrBits-1:0];
    end
    return out;
  endfunction

  // Reporting ---------------------------------------------------------------

  function automatic string step_text(input kac_lpm_step_t step);
    return $sformatf(
        "valid %b ctx %0d done %b next %0d hit %b hop %h parity_error %b format_error %b",
        step.valid,
        step.ctx,
        step.done,
        step.next,
        step.result.hit,
        step.result.hop,
        step.parity_error,
        step.format_error
    );
  endfunction

  function automatic string describe(input stim_t stim, input outcome_t expect_out);
    string text;
    text = $sformatf(
        "read ctx %0d last %b, address %h, kind %s, count %0d, branch %0d",
        stim.read.ctx,
        stim.read.last,
        stim.addr,
        stim.word[KindBit] ? "leaf" : "internal",
        count_of(
            stim.word
        ),
        expect_out.branch
    );
    for (int unsigned index = 0; index < Keys; index++) begin
      text = {
        text,
        $sformatf(
            "\n    key %0d %h%s",
            index,
            key_of(
                stim.word, index
            ),
            index < count_of(
                stim.word
            ) ? "" : " unused"
        )
      };
    end
    text = {text, "\n    slots"};
    for (int unsigned index = 0; index < Slots; index++) begin
      text = {text, $sformatf(" %05h", slot_of(stim.word, index))};
    end
    text = {
      text,
      $sformatf(
          "\n    parity bits %02h, failing slices %08b",
          stim.word[ParityLsb+:Slices],
          failing_slices(
              stim.word
          )
      )
    };
    return text;
  endfunction

  // Compare one step with the model
  task automatic check_step(input string name, input kac_lpm_step_t got, input stim_t stim,
                            input outcome_t expect_out);
    kac_lpm_step_t want;
    string         problem;
    want    = expect_out.step;
    problem = "";
    if (got.valid !== want.valid) begin
      problem = $sformatf("valid %b, expected %b", got.valid, want.valid);
    end else if (want.valid) begin
      if (got.ctx !== want.ctx) begin
        problem = $sformatf("ctx %0d, expected %0d", got.ctx, want.ctx);
      end else if (got.done !== want.done || got.parity_error !== want.parity_error
                   || got.format_error !== want.format_error) begin
        problem = "done or error flags differ";
      end else if (!want.done && got.next !== want.next) begin
        problem = $sformatf("next %0d, expected %0d", got.next, want.next);
      end else if (want.done && !want.parity_error && !want.format_error
                   && got.result !== want.result) begin
        problem = "leaf result differs";
      end else if (want.done && (want.parity_error || want.format_error)
                   && got.result.hit !== 1'b0) begin
        problem = "hit set with an error";
      end
    end
    if (problem == "") begin
      if (want.valid) steps_checked++;
      return;
    end
    mismatches++;
    if (first_problem == "") begin
      first_problem = $sformatf("%s at cycle %0d, %s", name, cycle, problem);
    end
    if (mismatches <= ReportLimit) begin
      $display("[%0d] NodeWords %s mismatch: %s\n    %s\n    expected %s\n    got      %s", cycle,
               name, problem, describe(stim, expect_out), step_text(want), step_text(got));
    end
  endtask

  task automatic check_pending();
    check_step("2048", step_full, pending, expect_full);
    check_step("512", step_small, pending, expect_small);
  endtask

  // Stimulus ------------------------------------------------------------------

  function automatic key_t random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Internal nodes get pointers on both sides of the layout size
  function automatic slot_t random_slot(input logic leaf);
    slot_t       slot;
    int unsigned pick;
    slot = slot_t'($urandom());
    if (leaf) return slot;
    pick = $urandom_range(99);
    if (pick < 55) begin
      slot[PtrBits-1:0] = PtrBits'($urandom_range(SmallWords - 1));
    end else if (pick < 85) begin
      slot[PtrBits-1:0] = PtrBits'($urandom_range(FullWords - 1, SmallWords));
    end else begin
      unique case ($urandom_range(
          3
      ))
        0: slot[PtrBits-1:0] = '0;
        1: slot[PtrBits-1:0] = PtrBits'(SmallWords - 1);
        2: slot[PtrBits-1:0] = PtrBits'(SmallWords);
        default: slot[PtrBits-1:0] = '1;
      endcase
    end
    return slot;
  endfunction

  function automatic word_t fix_parity(input word_t word);
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      word[ParityLsb+slice] = slice_odd(word, slice);
    end
    return word;
  endfunction

  function automatic word_t assemble(input logic leaf, input int unsigned count,
                                     input key_set_t keys, input slot_set_t slots);
    word_t word;
    word = '0;
    for (int unsigned index = 0; index < Keys; index++) begin
      word[KeyBits*index+:KeyBits] = keys[index];
    end
    for (int unsigned index = 0; index < Slots; index++) begin
      word[SlotLsb+SlotBits*index+:SlotBits] = slots[index];
    end
    word[CountLsb+:CountBits] = CountBits'(count);
    word[KindBit] = leaf;
    return fix_parity(word);
  endfunction

  // Keys from one of several styles, so that compares are decided in every bit range
  function automatic key_set_t random_keys(input int unsigned count, input bit sorted,
                                           input bit duplicates);
    key_set_t    keys;
    key_t        base;
    key_t        value;
    int unsigned style;
    int          position;
    int unsigned source;
    int unsigned target;

    base  = random_key();
    style = $urandom_range(4);
    for (int unsigned index = 0; index < Keys; index++) begin
      unique case (style)
        0, 1: keys[index] = random_key();
        2: keys[index] = base + key_t'($urandom_range(15));
        3: begin
          keys[index] = base;
          keys[index][KeyBits-1-:8] = 8'($urandom());
        end
        default: begin
          unique case ($urandom_range(
              2
          ))
            0: keys[index] = '0;
            1: keys[index] = '1;
            default: keys[index] = base;
          endcase
        end
      endcase
    end

    // Copy used keys onto others
    if (duplicates && count >= 2) begin
      repeat ($urandom_range(
          3, 1
      )) begin
        source = $urandom_range(count - 1);
        target = $urandom_range(count - 1);
        keys[target] = keys[source];
      end
    end

    // Sort the used keys
    if (sorted) begin
      for (int index = 1; index < int'(count); index++) begin
        value = keys[index];
        position = index - 1;
        while (position >= 0 && keys[position] > value) begin
          keys[position+1] = keys[position];
          position--;
        end
        keys[position+1] = value;
      end
    end

    // Fill unused keys, often with zero, which every address passes
    for (int unsigned index = count; index < Keys; index++) begin
      unique case ($urandom_range(
          4
      ))
        0, 1: keys[index] = '0;
        2: keys[index] = '1;
        default: keys[index] = random_key();
      endcase
    end
    return keys;
  endfunction

  // Address at, next to or away from a key
  function automatic key_t pick_addr(input word_t word);
    key_t        key;
    int unsigned index;
    index = count_of(word) == 0 ? $urandom_range(Keys - 1) : $urandom_range(count_of(word) - 1);
    key   = key_of(word, index);
    unique case ($urandom_range(
        9
    ))
      0, 1: return key;
      2: return key - key_t'(1);
      3: return key + key_t'(1);
      4: return '0;
      5: return '1;
      6: return random_key();
      7: begin
        index = $urandom_range(KeyBits - 1);
        key[index] = !key[index];
        return key;
      end
      default: begin
        key[31:0] = $urandom();
        return key;
      end
    endcase
  endfunction

  function automatic stim_t clean_stim(input logic leaf, input logic last);
    stim_t       stim;
    int unsigned count;
    key_set_t    keys;
    slot_set_t   slots;
    count = $urandom_range(Keys);
    keys  = random_keys(count, $urandom_range(99) < 60, $urandom_range(99) < 25);
    for (int unsigned index = 0; index < Slots; index++) begin
      slots[index] = random_slot(leaf);
    end
    stim.word         = assemble(leaf, count, keys, slots);
    stim.addr         = pick_addr(stim.word);
    stim.read.valid   = 1'b1;
    stim.read.last    = last;
    stim.read.ctx     = kac_lpm_ctx_t'($urandom());
    stim.data_flips   = '0;
    stim.parity_flips = '0;
    return stim;
  endfunction

  // Flip one data bit of a slice, or its parity bit
  function automatic stim_t add_flip(input stim_t stim, input int unsigned slice,
                                     input bit parity_bit);
    int unsigned position;
    if (parity_bit) begin
      position = ParityLsb + slice;
      stim.parity_flips[slice] = !stim.parity_flips[slice];
    end else begin
      if (slice == TailSlice) position = SlotLsb + $urandom_range(TailBits - 1);
      else position = KeyBits * slice + $urandom_range(KeyBits - 1);
      stim.data_flips[slice] = !stim.data_flips[slice];
    end
    stim.word[position] = !stim.word[position];
    return stim;
  endfunction

  function automatic stim_t random_stim();
    stim_t                    stim;
    logic                     leaf;
    logic                     last;
    int unsigned              pick;
    logic        [Slices-1:0] used;
    int unsigned              slice;

    // Choose the kind and level, mostly well formed
    pick = $urandom_range(99);
    if (pick < 40) begin
      leaf = KindInternal;
      last = 1'b0;
    end else if (pick < 80) begin
      leaf = KindLeaf;
      last = 1'b1;
    end else if (pick < 90) begin
      leaf = KindLeaf;
      last = 1'b0;
    end else begin
      leaf = KindInternal;
      last = 1'b1;
    end
    stim = clean_stim(leaf, last);

    // Put in parity faults, in distinct slices
    pick = $urandom_range(99);
    if (pick < 15) begin
      used = '0;
      repeat (pick < 12 ? 1 : $urandom_range(
          3, 2
      )) begin
        do slice = $urandom_range(Slices - 1); while (used[slice]);
        used[slice] = 1'b1;
        stim = add_flip(stim, slice, $urandom_range(1) == 1);
      end
    end
    return stim;
  endfunction

  // Gap cycle with noise on every input
  function automatic stim_t noise_stim();
    stim_t stim;
    stim.read.valid = 1'b0;
    stim.read.last  = 1'($urandom());
    stim.read.ctx   = kac_lpm_ctx_t'($urandom());
    for (int unsigned index = 0; index < WordBits; index += 32) begin
      stim.word[index+:32] = $urandom();
    end
    stim.addr = random_key();
    stim.data_flips = '0;
    stim.parity_flips = '0;
    return stim;
  endfunction

  // Sorted distinct keys, address placed at the low end, high end or middle of one branch
  function automatic stim_t branch_stim(input logic leaf, input logic last,
                                        input int unsigned count, input int unsigned branch,
                                        input int unsigned place);
    stim_t     stim;
    key_set_t  keys;
    slot_set_t slots;
    key_t      lower;
    key_t      upper;
    bit        zero_unused;

    keys[0] = {2'b00, 126'(random_key())} + key_t'(1);
    for (int unsigned index = 1; index < Keys; index++) begin
      keys[index] = keys[index-1] + key_t'({$urandom(), $urandom()}) + key_t'(1);
    end
    zero_unused = $urandom_range(1) == 1;
    for (int unsigned index = count; index < Keys; index++) begin
      if (zero_unused) keys[index] = '0;
    end
    for (int unsigned index = 0; index < Slots; index++) begin
      slots[index] = random_slot(leaf);
    end
    lower = branch == 0 ? '0 : keys[branch-1];
    upper = branch == count ? '1 : keys[branch] - key_t'(1);

    stim.word = assemble(leaf, count, keys, slots);
    unique case (place)
      0: stim.addr = lower;
      1: stim.addr = upper;
      default: stim.addr = lower + (upper - lower) / 2;
    endcase
    stim.read.valid   = 1'b1;
    stim.read.last    = last;
    stim.read.ctx     = kac_lpm_ctx_t'($urandom());
    stim.data_flips   = '0;
    stim.parity_flips = '0;
    return stim;
  endfunction

  // Internal node above the last level with a chosen pointer in the selected slot
  function automatic stim_t pointer_stim(input logic [PtrBits-1:0] pointer, input bit others_high);
    stim_t    stim;
    outcome_t out;
    stim = clean_stim(KindInternal, 1'b0);
    for (int unsigned index = 0; index < Slots; index++) begin
      stim.word[SlotLsb+SlotBits*index+:PtrBits] = others_high ? PtrBits
          '($urandom_range(FullWords - 1, SmallWords)) : PtrBits'($urandom_range(SmallWords - 1));
    end
    out = model(stim.read, stim.word, stim.addr, FullWords);
    stim.word[SlotLsb+SlotBits*out.branch+:PtrBits] = pointer;
    stim.word = fix_parity(stim.word);
    return stim;
  endfunction

  // Driver --------------------------------------------------------------------

  // Count what one read covers
  task automatic record(input stim_t stim, input outcome_t full_out, input outcome_t small_out);
    int unsigned              count;
    logic                     leaf;
    bit                       sorted;
    bit                       equal;
    bit                       format_fault;
    bit                       other_high;
    logic        [Slices-1:0] failing;

    count = count_of(stim.word);
    leaf  = stim.word[KindBit];
    level_kind[stim.read.last][leaf]++;
    ctx_seen[stim.read.ctx]++;

    // Key order and address placement
    sorted = 1'b1;
    equal  = 1'b0;
    for (int unsigned index = 0; index < count; index++) begin
      if (index > 0 && key_of(stim.word, index - 1) > key_of(stim.word, index)) sorted = 1'b0;
      for (int unsigned other = index + 1; other < count; other++) begin
        if (key_of(stim.word, index) == key_of(stim.word, other)) equal = 1'b1;
      end
    end
    if (sorted) count_sorted[count]++;
    else count_unsorted[count]++;
    if (equal) equal_keys++;
    for (int unsigned index = 0; index < count; index++) begin
      if (stim.addr == key_of(stim.word, index)) addr_equal++;
      if (stim.addr + key_t'(1) == key_of(stim.word, index)) addr_below++;
      if (stim.addr == key_of(stim.word, index) + key_t'(1)) addr_above++;
    end
    if (stim.addr == '0) addr_zero++;
    if (stim.addr == '1) addr_ones++;

    // Outcome classes
    failing = failing_slices(stim.word);
    format_fault = full_out.kind_bad || small_out.range_bad;
    if (full_out.parity_bad) begin
      parity_errors++;
      if (format_fault) parity_with_format++;
      if ($countones(failing) > 1) multi_slice_errors++;
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        if (failing[slice] && stim.data_flips[slice]) data_flip_hits[slice][format_fault]++;
        if (failing[slice] && stim.parity_flips[slice]) parity_flip_hits[slice][format_fault]++;
      end
    end else if (full_out.kind_bad) begin
      if (leaf) leaf_above_last++;
      else internal_at_last++;
    end else if (leaf) begin
      leaf_branch[full_out.branch]++;
      leaf_hit_flag[full_out.step.result.hit]++;
    end else begin
      internal_branch[full_out.branch]++;
      other_high = 1'b0;
      for (int unsigned index = 0; index < Slots; index++) begin
        if (index != full_out.branch && 32'(slot_of(
                stim.word, index
            ) & slot_t'(11'h7ff)) >= SmallWords) begin
          other_high = 1'b1;
        end
      end
      if (small_out.range_bad) begin
        range_errors++;
        if (full_out.step.next == kac_lpm_ptr_t'(SmallWords)) range_edge_high++;
      end else begin
        if (other_high) range_other_slot++;
        if (full_out.step.next == kac_lpm_ptr_t'(SmallWords - 1)) range_edge_low++;
      end
    end
  endtask

  // Check the steps of the last cycle, then drive one cycle
  task automatic tick(input stim_t stim);
    check_pending();
    read         = stim.read;
    node         = kac_lpm_node_t'(stim.word);
    key_addr     = stim.addr;
    pending      = stim;
    expect_full  = model(stim.read, stim.word, stim.addr, FullWords);
    expect_small = model(stim.read, stim.word, stim.addr, SmallWords);
    if (stim.read.valid) begin
      reads++;
      if (previous_valid && stim.read.ctx != previous_ctx) ctx_changes++;
      record(stim, expect_full, expect_small);
    end else begin
      gaps++;
    end
    previous_valid = stim.read.valid;
    previous_ctx   = stim.read.ctx;
    @(negedge clk);
    cycle++;
  endtask

  task automatic send(input stim_t stim);
    while ($urandom_range(99) < gap_percent) tick(noise_stim());
    tick(stim);
  endtask

  // Hold reset with no reads and check that no step is offered
  task automatic hold_reset();
    read = '0;
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
      if (step_full.valid !== 1'b0 || step_small.valid !== 1'b0) begin
        fail($sformatf("cycle %0d: step offered while in reset", cycle));
      end
    end
    pending = noise_stim();
    expect_full = model(pending.read, pending.word, pending.addr, FullWords);
    expect_small = model(pending.read, pending.word, pending.addr, SmallWords);
    previous_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // Reset with a step on the outputs, then read in the first cycle after it
  task automatic reset_mid_traffic();
    tick(random_stim());
    check_pending();
    #1;
    rst_n = 1'b0;
    #1;
    if (step_full.valid !== 1'b0 || step_small.valid !== 1'b0) begin
      fail($sformatf("cycle %0d: step still offered after reset was asserted", cycle));
    end
    @(negedge clk);
    cycle++;
    hold_reset();
    tick(random_stim());
    reset_reads++;
  endtask

  // Phases -------------------------------------------------------------------

  task automatic run_branches();
    for (int unsigned shape = 0; shape < 4; shape++) begin
      for (int unsigned count = 0; count <= Keys; count++) begin
        for (int unsigned branch = 0; branch <= count; branch++) begin
          for (int unsigned place = 0; place < 3; place++) begin
            send(branch_stim(shape[0], shape[1], count, branch, place));
          end
        end
      end
    end
  endtask

  task automatic run_slices();
    stim_t stim;
    logic  leaf;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned parity_bit = 0; parity_bit < 2; parity_bit++) begin
        for (int unsigned with_format = 0; with_format < 2; with_format++) begin
          repeat (SliceRepeats) begin
            leaf = 1'($urandom());
            stim = clean_stim(leaf, with_format == 1 ? !leaf : leaf);
            send(add_flip(stim, slice, parity_bit == 1));
          end
        end
      end
    end
  endtask

  task automatic run_pointers();
    repeat (PointerRepeats) begin
      send(pointer_stim('0, 1'b1));
      send(pointer_stim(PtrBits'(SmallWords - 1), 1'b1));
      send(pointer_stim(PtrBits'(SmallWords), 1'b0));
      send(pointer_stim('1, 1'b0));
      send(pointer_stim(PtrBits'($urandom()), 1'($urandom())));
    end
  endtask

  task automatic run_random();
    for (int unsigned index = 0; index < RandomReads; index++) begin
      if (index % PhaseReads == 0) begin
        unique case ($urandom_range(
            3
        ))
          0: gap_percent = 0;
          1: gap_percent = 20;
          2: gap_percent = 50;
          default: gap_percent = 85;
        endcase
      end
      if (index == ResetRead) begin
        reset_mid_traffic();
        $display("[%0d] reset in mid-traffic, read in the first cycle after it", cycle);
      end
      send(random_stim());
      if (index % ProgressReads == ProgressReads - 1) begin
        $display("[%0d] random read %0d: %0d steps checked, %0d mismatches", cycle, index + 1,
                 steps_checked, mismatches);
      end
    end
  endtask

  // Coverage ------------------------------------------------------------------

  task automatic require(input string name, input int unsigned hits);
    if (hits == 0) missing = {missing, " ", name};
  endtask

  task automatic report_coverage();
    string line;
    line = "";
    for (int unsigned branch = 0; branch < Slots; branch++) begin
      line = {line, $sformatf(" %0d/%0d", internal_branch[branch], leaf_branch[branch])};
      require($sformatf("internal_branch_%0d", branch), internal_branch[branch]);
      require($sformatf("leaf_branch_%0d", branch), leaf_branch[branch]);
    end
    $display("branch 0 to 7, internal/leaf:%s", line);

    line = "";
    for (int unsigned count = 0; count <= Keys; count++) begin
      line = {line, $sformatf(" %0d/%0d", count_sorted[count], count_unsorted[count])};
      require($sformatf("count_%0d_sorted", count), count_sorted[count]);
      if (count >= 2) require($sformatf("count_%0d_unsorted", count), count_unsorted[count]);
    end
    $display("count 0 to 7, sorted/unsorted:%s", line);

    line = "";
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      line = {
        line,
        $sformatf(
            " %0d/%0d/%0d/%0d",
            data_flip_hits[slice][0],
            data_flip_hits[slice][1],
            parity_flip_hits[slice][0],
            parity_flip_hits[slice][1]
        )
      };
      for (int unsigned with_format = 0; with_format < 2; with_format++) begin
        require($sformatf("slice_%0d_data_flip_format_%0d", slice, with_format),
                data_flip_hits[slice][with_format]);
        require($sformatf("slice_%0d_parity_flip_format_%0d", slice, with_format),
                parity_flip_hits[slice][with_format]);
      end
    end
    $display("slice 0 to 7, data flip alone/with format, parity flip alone/with format:%s", line);

    line = "";
    for (int unsigned ctx = 0; ctx < LpmCtx; ctx++) begin
      line = {line, $sformatf(" %0d", ctx_seen[ctx])};
      require($sformatf("ctx_%0d", ctx), ctx_seen[ctx]);
    end
    $display("contexts:%s", line);

    $display("internal above last %0d, leaf at last %0d, leaf above last %0d, internal at last %0d",
             level_kind[0][0], level_kind[1][1], level_kind[0][1], level_kind[1][0]);
    $display("errors: parity %0d (with format fault %0d, several slices %0d), leaf above last %0d,",
             parity_errors, parity_with_format, multi_slice_errors, leaf_above_last);
    $display("  internal at last %0d, pointer range at 512 words %0d", internal_at_last,
             range_errors);
    $display("pointers: 511 accepted %0d, 512 refused %0d, other slot out of range %0d",
             range_edge_low, range_edge_high, range_other_slot);
    $display("addresses: equal to a key %0d, one below %0d, one above %0d, zero %0d, all ones %0d",
             addr_equal, addr_below, addr_above, addr_zero, addr_ones);
    $display("leaf results: miss %0d, hit %0d, equal keys %0d", leaf_hit_flag[0], leaf_hit_flag[1],
             equal_keys);
    $display("reads %0d, gap cycles %0d, back-to-back context changes %0d, reads after reset %0d",
             reads, gaps, ctx_changes, reset_reads);

    require("parity_error", parity_errors);
    require("parity_with_format", parity_with_format);
    require("multi_slice_error", multi_slice_errors);
    require("leaf_above_last", leaf_above_last);
    require("internal_at_last", internal_at_last);
    require("pointer_range_error", range_errors);
    require("pointer_511_accepted", range_edge_low);
    require("pointer_512_refused", range_edge_high);
    require("other_slot_out_of_range", range_other_slot);
    require("equal_keys", equal_keys);
    require("addr_equal", addr_equal);
    require("addr_below", addr_below);
    require("addr_above", addr_above);
    require("addr_zero", addr_zero);
    require("addr_ones", addr_ones);
    require("leaf_miss", leaf_hit_flag[0]);
    require("leaf_hit", leaf_hit_flag[1]);
    require("gaps", gaps);
    require("ctx_changes", ctx_changes);
    require("reset_reads", reset_reads);
  endtask

  // Test ----------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    read = '0;
    node = '0;
    key_addr = '0;
    cycle = 0;
    gap_percent = 0;
    first_problem = "";
    missing = "";
    previous_valid = 1'b0;
    previous_ctx = '0;
    if ($bits(kac_lpm_node_t) != WordBits) begin
      fail($sformatf("node word has %0d bits, expected %0d", $bits(kac_lpm_node_t), WordBits));
    end
    if ($bits(kac_lpm_leaf_slot_t) != SlotBits || $bits(kac_lpm_ptr_t) != PtrBits) begin
      fail("slot or pointer width differs from the node word layout");
    end
    @(negedge clk);
    hold_reset();

    $display("[%0d] every branch at every count, kind and level", cycle);
    gap_percent = 0;
    run_branches();
    gap_percent = 30;
    run_branches();
    $display("[%0d] parity faults in every slice, alone and with a format fault", cycle);
    run_slices();
    $display("[%0d] child pointers at the edge of 512 words", cycle);
    run_pointers();
    $display("[%0d] %0d random reads", cycle, RandomReads);
    run_random();

    // Drain the last step
    tick(noise_stim());
    check_pending();

    $display("[%0d] %0d steps checked, %0d mismatches", cycle, steps_checked, mismatches);
    report_coverage();
    if (mismatches != 0) begin
      fail($sformatf("%0d steps differ from the model, first: %s", mismatches, first_problem));
    end
    if (missing != "") fail({"never hit:", missing});
    $display("PASS tb_kac_lpm_node");
    $finish;
  end

endmodule
