Kerry-ACL microarchitecture
===========================

Kerry-ACL runs up to 16 lookups at once, one per lookup context, and returns their results in key order through 32 result slots. A lookup passes a front end, which hashes its enabled source lengths, probes the Bloom filter and reads the root entries of the positive lengths, and a walk engine, which reads trie nodes from two node banks and compares each stored rule with the key. The behaviour seen at the ports is given in the interface specification.

.. code-block:: text

   key bus --> kac_keyq --> kac_hash --> kac_bloom --> kac_root --> kac_walk <--> kac_match
               contexts     4 x CRC-32   8 filter      root table   node banks     compare lanes
               key store    length walk  banks         visited set  trie queues    best match
                                                                        |              |
   result bus <----------------------------------------- kac_rob <------+--------------+
   AXI4-Lite --> kac_reg: settings, commits to the filter, root and node RAMs, epochs, counters

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Unit
     - Holds
     - Does
   * - ``kac_reg``
     - Table settings, staging words, commit epoch, counters
     - AXI4-Lite slave through the shared ``kac_axil_slave``. Drives the commit bus and counts returned results
   * - ``kac_keyq``
     - 16 contexts, free list, admission FIFO, key store in three register files
     - Accepts a key when a context and a result slot are free, broadcasts the allocation, serves key reads to the hash unit and both compare lanes
   * - ``kac_hash``
     - Length walker, four CRC-32 units
     - Takes contexts in admission order and sends the four longest remaining enabled lengths of the current context per cycle as one probe group
   * - ``kac_bloom``
     - Eight 32 x 32 filter banks, a window of four probe groups
     - Grants pending probes oldest first, one per bank per cycle and independently per half, replays the rest, and retires resolved probes in issue order, up to four per cycle
   * - ``kac_root``
     - Root table, positive FIFO, one visited set
     - Drops repeated, invalid, wrong-type and beaten tries, checks root parity and passes tries to the walk
   * - ``kac_walk``
     - Two node banks, walk state per context, a shared pool of 64 trie-queue entries
     - Schedules one node read per bank per cycle, follows list and child pointers, counts reads against the bound, searches the wildcard trie last and completes lookups
   * - ``kac_match``
     - Best match and default action per context
     - Two compare lanes with parity check, best-match update, stop decisions and result formation
   * - ``kac_rob``
     - 32 result slots in two register files, a two-entry head cache
     - Allocates slots in key order, stores results out of order and returns them in order. Drives the drain epoch

Shared definitions are in ``kac_pkg``: widths, the key, node, root and settings layouts, and one packed struct for each interface below. Assertion macros are in ``kac_assert.svh``. RAMs are instantiated through ``kac_ram_sp`` and ``kac_rf_1r1w``, clock gates through ``kac_clkgate``, and the host-port handshakes through ``kac_axil_slave``, which the LPM engine shares.

Interfaces between units
------------------------

Every struct carries a ``valid`` bit or travels with a valid/ready pair. A strobe is a one-cycle pulse with no back-pressure, and its receiver must act on it in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Signal (struct)
     - From, to
     - Contract
   * - ``cfg`` (``kac_table_cfg_t`` x 8)
     - reg, all
     - Current settings of each table. Changes in the cycle after the write is accepted
   * - ``commit`` (``kac_commit_t``)
     - reg, bloom, root, walk
     - Strobe. The owner of the target RAM writes ``data`` at ``index`` in that cycle, ahead of any read of that RAM. The register unit gives the write response in a later cycle
   * - ``commit_epoch``
     - reg, rob
     - Current commit epoch. It advances at the end of the cycle of a commit strobe or a settings write
   * - ``alloc`` (``kac_alloc_t``)
     - keyq, walk, match
     - Strobe in the cycle a key is accepted, with its context, result slot, table and latched key type, bound and default action. Receivers initialize their per-context state
   * - ``rob_alloc`` (``kac_rob_alloc_t``)
     - keyq, rob
     - Strobe with the key's tag in the cycle a key is accepted. The slot is the ROB's tail, given by ``slot_tail`` while ``slot_avail`` is high
   * - ``adm`` (``kac_adm_t``)
     - keyq, hash
     - Valid/ready FIFO of accepted contexts in admission order
   * - ``hash_key_ctx`` to ``hash_key_src``
     - hash, keyq
     - Read of a context's source address. The data follow the address by one cycle
   * - ``lane_key_ctx`` to ``lane_key``, ``lane_key_table``
     - walk, keyq, match
     - Two key reads, one per compare lane. The walk names each lane's context in the issue cycle, and the key reaches kac_match in the next cycle together with the node word
   * - ``grp`` (``kac_probe_grp_t``)
     - hash, bloom
     - Valid/ready. Up to four probes of one context, longest first in ``probe[0]``, with ``last`` set on the context's last group. A context with no enabled length sends one group with no valid probe and ``last`` set
   * - ``token`` (``kac_token_t`` x 4)
     - bloom, root
     - Retired probes of one cycle in issue order, lane 0 oldest. Sent only while ``token_ready`` is high, which the root unit keeps high while its positive FIFO has room for four. A retiring probe is passed when it is positive or last
   * - ``trie`` (``kac_trie_t``)
     - root, walk
     - Valid/ready, one per cycle in context order. ``has_trie`` pushes a trie onto the context's queue, ``parity_error`` aborts the lookup, ``last`` marks the context's front end done. Several may be set in one transfer. Ready is low while the pool is full
   * - ``best`` (``kac_best_t`` x 16)
     - match, root, walk
     - Best rule ID so far of each context, registered
   * - ``lane_req``, ``lane_word``
     - walk, match
     - Lane 0 takes a bank-0 IPv4 word or an IPv6 pair (``lane_word[0]`` bank 0, ``lane_word[1]`` bank 1), lane 1 a bank-1 IPv4 word. Valid in the cycle the RAM data is out, one cycle after the read was issued
   * - ``lane_resp`` (``kac_lane_resp_t`` x 2)
     - match, walk
     - Registered verdict in the cycle after ``lane_req``: parity error, match, priority flag, ``stop``, next pointer, child pointer for the destination bit at the request's depth, and the context's best after this word
   * - ``done`` (``kac_done_t``)
     - walk, match, keyq
     - Strobe when a lookup completes, no earlier than the cycle after its last ``lane_resp``. The context is free from the next cycle
   * - ``rob_wr`` (``kac_rob_wr_t``)
     - match, rob
     - Strobe with the final result, in the cycle after ``done``
   * - ``slot_avail``, ``slot_tail``
     - rob, keyq
     - A slot is free, and which one the next key takes
   * - ``drain_epoch``
     - rob, reg
     - Epoch of the oldest slot not yet returned, or the commit epoch when no slot is taken

For a priority word, ``stop`` means the trie ends: the word matched, or its ID is not below the best before this word. For an ordinary word it means the list ends: the word matched, its ID is not below the best, or its next pointer is null.

Front end
---------

``kac_keyq`` keeps a free list of contexts and accepts a key when a context is free and ``slot_avail`` is high. It writes the key into three 1R1W register files, one per reader, each holding only the fields its reader uses: the source address for the hash unit, the whole key and table ID for lane 0, and the IPv4 fields and table ID for lane 1. Register files read synchronously, so every reader names its context one cycle ahead. The key type, bound and default action of the table are latched into the ``alloc`` broadcast. A context returns to the free list on ``done``.

``kac_hash`` takes one context at a time from the admission FIFO, reads its source address and samples its table's length vector once. Each cycle it selects the four highest enabled lengths, W down to 1, that it has not yet sent, masks the source address to each length and computes four CRC-32 values in parallel. Each probe has one CRC network for both key types. For an IPv4 key the network takes the low 32 bits of the source field, and the mask clears the 96 bits above them whatever the key holds there. The mask is decoded as for an IPv6 length 96 greater, but the length byte of the message is the true length, 1 to 32. The table byte and the shorter message change the CRC by a constant per table and key type, which is added from a 16-entry table computed at elaboration. Only the 24 CRC bits that form k1 and k2 are built. A new context starts in the cycle after the previous context's last group, so groups of one context are contiguous.

``kac_bloom`` holds up to four probe groups, one group per window row, so groups enter and tokens leave without shifting lanes. A probe's bank in its half is bits 11:10 of its index, and its word in that bank bits 9:5. Each filter bank serves one read per cycle, and each half arbitrates independently: for each bank, the oldest probe (oldest row, then lowest lane) that still needs that bank wins, and a group being accepted may take a bank that the window leaves idle in that cycle. A probe is resolved when both of its bits have been read. The head row retires its probes in lane order, each one in the cycle its last read returns or, if a lower lane is still waiting, together with that lane. Retirement pauses while ``token_ready`` is low. A row whose reads all returned before it reached the head retires in its first cycle at the head, and so does the empty last group of a context with no enabled length, which needs no read. A filter commit takes its bank in that cycle, and that bank's grant waits. The oldest probe always wins its banks, but probes of one row that need the same bank are read one per cycle. On an idle window the last of four probes whose k1 fall in one bank retires four cycles after its group is accepted, against one cycle for a single probe, and the last probe of a second such row retires four cycles after that of the first. The window sustains about 3.1 probes per cycle at full groups, measured by the filter unit testbench.

``kac_root`` pops one token per cycle. A positive token looks up its k1 in the visited set, where the set is cleared after each context's last token. A repeated k1 is dropped. Otherwise the k1 is recorded while the set has room, and the root entry is read. In the next cycle the entry is checked: a parity error sends an abort, and an invalid entry, a key-type mismatch or a threshold not below ``best`` drops the trie. The rest go to the walk as ``trie``. The last token of a context sends ``last``, after all of its positives. A root commit takes the RAM in its cycle, and the read waits one cycle.

Walk
----

``kac_walk`` keeps, for each context, its state, current pointer, depth, saved child, read count, bound, key type, table ID, age and error flags. Tries waiting for a context are held in a pool of 64 entries shared by all contexts. Each context keeps the head of its queue in its own register, and the rest of the queue is a linked list whose entries and links sit in two 1R1W register files, with a free list. The pool accepts one push per cycle, and a trie start takes the context's head register, so several contexts can start tries in one cycle. One register-file read per cycle refills a head that was just taken, or drains the queue of a stopped context. The root unit stalls only when all 64 entries are used. A context never waits on the front end except for its wildcard trie, so the pool always drains.

Each dependent node read takes two cycles:

1. Issue. The scheduler picks, per bank, the oldest ready context that needs that bank, and drives the RAM address. An IPv6 context needs both banks and is served only when it is the oldest ready context. A commit write to a bank takes that bank in its cycle.
2. Read and compare. The RAM data is out, ``lane_req`` names the context, and ``kac_match`` compares the word with the key and registers its verdict.

In the verdict cycle, the one after the compare, the walk takes ``lane_resp`` and sets the next pointer: the next list word, the saved child, or the end of the trie. A context whose verdict goes on within the trie bids for its next read in that same cycle, with the bank of the new pointer, and the scheduler weighs it with the contexts that were already ready. When it loses its bank, it waits in the ready state like any other context. The compare of that read sees the best match after the previous word, because ``kac_match`` updates the best in the verdict cycle. When the trie ends, the next trie of the context is popped and its threshold is compared with ``lane_resp.best`` in the verdict cycle, and its first read issues in the following cycle. A lookup that makes eight node reads in one trie, with no bank conflict, therefore spends 16 cycles in the walk from its first issue to its last verdict.

Before each read the count is compared with the bound latched at admission, and a context whose count is not below it stops with the overrun flag. A parity error from a lane stops the context with the parity flag. A parity abort from the root unit is queued behind the tries that came before it, so the first error in search order is the one reported. A stopped context discards its queued tries and those that still arrive, and completes when its front end is done and its queue is drained. When a context's queue is empty and its front end is done, its table's ``WILDCARD`` register is loaded into the head register as one more queue entry. Its threshold is compared with the best when it starts, like any other trie, and it is searched when it is valid, its key type equals the context's and its threshold beats the best. Otherwise the lookup completes. Completions are taken one per cycle, and each frees its context at once.

``kac_match`` decodes the word or pair into one rule layout with 128-bit prefixes and compares source and destination prefixes under their length masks, both port ranges, the protocol and the table ID, and checks parity. For an IPv4 word only bits 31:0 of the key's address fields reach the prefix compare and the child choice, and lane 1 reads a key copy that holds no other address bits. It holds each context's best rule and action, updated in the verdict cycle, and forms the result on ``done``: the best rule and action when there is one and no error flag, and otherwise the default action latched at admission.

Return
------

``kac_rob`` allocates slots at its tail in key order and marks a slot complete when its ``rob_wr`` arrives. Tag and commit epoch are written into one register file at allocation, and results into a second one at completion, so each takes one write per cycle. The complete bits are flops. A two-entry head cache always holds the two oldest slots, and each pop reads the slot two places behind the head, so the head slot leaves on the result bus in the cycle after it is complete and results can leave one per cycle. The result handshake frees the slot.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Implementation
   * - Node banks
     - 2 x ``NodeWords`` x 224
     - Single-port RAM macros through ``kac_ram_sp``
   * - Root table
     - 4,096 x 28
     - Single-port RAM macros
   * - Filter banks
     - 8 x 32 x 32
     - Single-port RAM macros
   * - Key store
     - 16 x 299, in three copies narrowed to their readers
     - 1R1W register-file macros through ``kac_rf_1r1w``
   * - Trie-queue pool
     - 64 entries and links
     - 1R1W register-file macros, heads in clock-gated flops
   * - Result slots
     - 32 x tag, epoch and result
     - 1R1W register-file macros behind a two-entry head cache
   * - Probe window, visited set, context state
     - Small
     - Clock-gated flops

Every single-port RAM performs one read or one write per cycle, and a register file one read and one write. Read data appear in the cycle after the read.

Reset
-----

``rst_ni`` resets every control register asynchronously: the free lists, FIFO pointers, valid bits, context states, result slots, settings, epochs and counters. Data arrays are not reset. The admission FIFO, probe window, positive FIFO, pool and result slots are empty after reset, and every context and slot is free, so a key can be accepted in the first cycle after reset.
