Design review
=============

The classifier's plan was reviewed twice before its RTL was written, each time by reviewers who had only the requirements and the plan. Each finding below was shown with a concrete failing case. The change of the walk's dependent read loop from three cycles to two (DR22) was reviewed in the same way, from the requirements and the changed plan alone, and showed no fault. Its one open point, the path from a verdict through the scheduler to the node RAM address in one cycle, is timed by ``make synth`` and by the layout of kac_walk. The table gives the fix that is in the design and the test or run that covers it. Test names are those of ``make test`` and the top-level test list in the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - An IPv6 key probes positive on a k1 whose root entry names an IPv4 trie, either by a false positive or because its own prefix was moved to the wildcard trie. Without a key type in the root entry, two unrelated IPv4 words were read as one IPv6 node. The reverse case also occurs
     - High
     - The root entry carries the key type of its trie, and a trie of the other type is dropped before any node read
     - ``type_mismatch_k1``
   * - DR2
     - Rules moved to the wildcard trie were never searched in a table without length-0 rules, because length bit 0 meant "has wildcard rules". Removing and re-adding the wildcard trie through two registers let a lookup walk a reclaimed word, and the change did not advance the epoch
     - High
     - The ``WILDCARD`` register holds valid, key type, pointer and threshold in one write, and its valid bit is length bit 0. Every settings write and every commit advances the commit epoch
     - ``moved_to_wildcard``, ``commit_in_flight``
   * - DR3
     - A legal list of 1,100 any-any rules at the wildcard root needs 1,100 reads for a key that matches only the last rule, which no 10-bit bound allows
     - Medium
     - The bound has 13 bits
     - ``long_list``, ``bound_cases``
   * - DR4
     - With 4,096 IPv4 rules every node word was used, so a copy-on-write change at a full table had no free word and could not be hitless
     - High
     - Each bank has 2,096 words, 48 of them spare. Pointers have 13 bits and the root entry 28 bits, 259.25 bits per rule
     - ``full_update``
   * - DR5
     - With 32 IPv4 lengths enabled and the only positive in the last probe group, four-cycle reads and per-group filter completion gave 51 to 58 cycles of latency
     - High
     - A shorter dependent read loop (two cycles since DR22), probes resolved per filter half and retired in order from a 16-probe window, positives passed on one at a time
     - ``latency_ipv4_32``
   * - DR6
     - IPv6 with 128 lengths enabled and the only positive at a short length needs 32 cycles of hashing before that probe, about 69 cycles in all
     - Medium
     - None within the four CRC units and the four filter banks per half that the requirements fix. The figures are measured and listed for lookups of one node read: 101 cycles at 128 lengths on a searched source address, and more than 48 from 50 lengths on. DR22 gives those of eight reads
     - ``latency_ipv6_128``, ``latency_ipv6_len49``, ``latency_ipv6_len50``, ``latency_ipv6_len128``
   * - DR7
     - Results were returned from the contexts, so a finished lookup held its context until every older one had returned, and 16 contexts crossed 8.6 cycles per lookup at about nine reads per lookup
     - High
     - Contexts are freed at completion and results wait in 32 result slots. Two-cycle read loop (DR22)
     - ``acl4k``
   * - DR8
     - Two-group filter windows with joint grants delivered about 2.35 probes per cycle, too few for IPv4 sets with more than 20 source lengths
     - High
     - Independent grants per filter half, a 16-probe window and in-order retirement
     - ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len32``
   * - DR9
     - ASAP7 has no enable flops, so holding the 16 x 307-bit key store by multiplexers alone took the estimate to about 50,700 cells
     - Medium
     - Stored arrays are written through clock gates, and read ports carry only the fields their readers use
     - ``make synth``, cells per unit
   * - DR10
     - Lowering a table's bound while a lookup was in flight let it run past both bounds, because the walk stopped only when the count equalled the bound
     - Low
     - The bound is latched at admission and a read is issued only while the count is below it
     - ``bound_change``
   * - DR11
     - A key matches only R20, in the wildcard trie. Software publishes R10 under the key's /24 with a root commit and then removes R20 with a wildcard write. A lookup that probed the /24 before the first publish and reaches the wildcard trie after the second returns a miss, which no version of the table gives
     - High
     - The update procedure requires the drain epoch to reach each publish's epoch before the next publish
     - ``back_to_back_publish``
   * - DR12
     - A key admitted before a table's key type changes to IPv6 reads the new wildcard root with the old type and decodes one word of an IPv6 pair as an IPv4 node, which can return a false hit
     - High
     - The ``WILDCARD`` register carries a key type, and a wildcard trie of another type than the lookup's is skipped
     - ``wildcard_key_type``
   * - DR13
     - A reset asserted close to a clock edge during a commit changes the RAM's enable and address pins inside its setup window, which can corrupt a word that the plan declared kept across reset
     - Medium
     - RAM contents are undefined after every reset, and software reloads the filter, root table and nodes before it enables a table
     - ``reset_mid_traffic``
   * - DR14
     - Lookups with about ten tries each filled a four-entry trie queue per context, so the in-order front end stalled behind one context and the rate fell to one lookup per 15 cycles or worse
     - High
     - Tries wait in one pool of 64 entries shared by all contexts as linked lists, so the front end stalls only when the whole pool is full
     - ``many_tries``

Changes after the first RTL
---------------------------

Two faults of the plan showed up only when the RTL was measured, and their fixes (DR15 and DR16) changed the architecture. These changes then had one review of the kind described above, by a reviewer who read only the requirements, the interface specification and the microarchitecture document. Its cases are DR17 to DR21. Each was run on the design as it stood, as a directed test, a unit test, an assertion or a proof.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR15
     - The 16-probe window with retirement a cycle after the last read sustained 2.73 probes per cycle at full groups, not the 3.5 that the plan assumed, so IPv4 throughput with 24 enabled source lengths was 8.86 cycles per lookup
     - Medium
     - The window holds one probe group per row, an entering group may take banks left idle in its cycle, and a head row retires as soon as every valid probe in it is resolved. The rate is 3.10 probes per cycle. The figures from 25 enabled lengths on still miss and are listed as known issues
     - ``tb_kac_bloom`` figure ``bloom_full_groups``, ``acl4k_len24``, ``acl4k_len32``
   * - DR16
     - The first full-size synthesis counted 103,203 standard cells against a budget of 50,000. The key store (23,268 cells) and the 64-entry trie-queue pool with three read ports (18,631) were the largest parts
     - High
     - The key store moved to three 1R1W register files, one per reader. The trie-queue pool keeps each context's head in a register and the rest in register files. The result slots moved to register files behind a two-entry head cache. The filter window was restructured as for DR15, and each probe shares one CRC network between IPv4 and IPv6
     - ``make synth``, cells per unit
   * - DR17
     - Three or more tries for one context arrive back to back while its trie queue is refilled. A push in the refill read cycle writes the link of the list's only entry, so a refill that took the stale link would lose the new trie and leak its pool entry, and 64 leaks would hang the root unit. A push while the head register is empty during a refill could also overtake the queue
     - High
     - None needed. A take of a single-entry list that meets a push restarts the list at the new entry and never uses the link. A push goes to the head register, and the walk starts an arriving trie directly, only when nothing is queued or being refilled. Assertions now check that every pushed entry leaves in push order and that the pool is empty when every context is idle
     - ``tb_kac_walk`` phase "root transfers meeting queue refills" (every refill phase with 1 to 4 or more listed entries), assertions ``pool_order_a``, ``pool_mirror_a``, ``pool_drained_a``, ``idle_queue_a``, ``many_tries``
   * - DR18
     - The head (slot 5) leaves in cycle t, so the head cache refill reads slot 7 in t. A result for slot 7 is written in t, or in t+1 when the read data return, or a key is allocated to slot 7 in t while only slots 5 and 6 are taken. A cache that kept the register file's old data would return the right tag with a wrong result, or a wrong tag and a stale epoch that lets the drain epoch run ahead
     - High
     - None needed. A result for a cached slot or for the slot being fetched is written straight into the cache and wins over read data returning in the same cycle. A key allocated while fewer than two other slots are taken goes straight into the cache and starts no read
     - ``make formal`` (``kac_rob`` properties ``rob_head_payload``, ``rob_watch_result``, ``rob_watch_drain`` and a cover of each collision), ``tb_kac_rob``
   * - DR19
     - An IPv4 key carries non-zero bits above bit 31 of its address fields (an IPv4-mapped address). They must reach neither the CRC nor either compare lane, and the CRC's length byte must be the true length 1 to 32, where the shared CRC network sees IPv4 lengths raised by 96
     - High
     - None needed. The hash mask clears the upper 96 bits, the length byte is the true length, and a per-table constant corrects the CRC. The compare lanes use only address bits 31:0
     - ``tb_kac_hash`` phase ``ipv4_upper`` (every length 1 to 32), ``tb_kac_walk`` (random 128-bit keys on both lanes), ``ipv4_upper_bits``
   * - DR20
     - A window row that resolved before it became the head, and the empty last group of a key whose table has no enabled length (every key after reset), never retire under a rule that retires the head row in the cycle its last read returns. Four head-row probes whose k1 fall in one bank take four cycles, not two
     - Low
     - None needed in the RTL, which retires a head row once every valid probe in it is resolved. The microarchitecture document said otherwise and was corrected, and the one-bank timing was measured at four cycles
     - ``tb_kac_bloom`` retirement cases and figure ``bloom_one_bank_group``
   * - DR21
     - At 3.10 probes per cycle the front end needs about n/3.11 cycles per lookup at n enabled source lengths, so the IPv4 throughput target is crossed from about 27 lengths, not only at 32
     - Medium
     - None. The target is met up to 24 enabled lengths and missed from 25, where the filter sustains about 3.0 probes per cycle on the generated set. The misses are listed as known issues
     - ``acl4k_len24`` to ``acl4k_len28``, ``acl4k_len32``
   * - DR22
     - A lookup that makes eight node reads in one trie after its only positive, at length 1, took 59 cycles with 32 IPv4 lengths enabled and more than 48 from 18 IPv4 and 23 IPv6 lengths on searched source addresses, because each dependent read took three cycles. DR5 and DR6 had been measured on lookups of one node read
     - High
     - A context whose verdict goes on within its trie bids for its next read in the verdict cycle, so a dependent read takes two cycles. The rest of the miss comes from the filter replays of DR6 and from one cycle for each change of trie, and is listed. By an exhaustive search of the filter's timing, a lookup with at most four positive lengths and eight node reads can exceed 48 cycles from 26 IPv4 and 30 IPv6 lengths, and on searched source addresses it takes 53 cycles at 32 IPv4 lengths and 119 at 128 IPv6 lengths
     - ``latency_deep_ipv4_26`` to ``latency_deep_ipv6_128``, ``latency_multi_ipv4_25`` to ``latency_multi_ipv6_128``

LPM engine
----------

The plan of the LPM engine was reviewed once before its RTL was written, by a reviewer who had only the requirements and that plan. The reviewer worked plain lookups (a /0 route alone, a /128 route, a prefix that ends at the all-ones address, keys at an endpoint and one below it, depth 0), a commit against a read of the same word, a root write against an admission, reclaim and the epoch wrap, and found them correct. The findings below were fixed in the plan before the RTL was written. Test names are those of the LPM engine's verification plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Eight depth-7 lookups are in flight and the result bus is held low. Every walk has ended, but a drain epoch taken from the head context's admission epoch stays at that epoch, so after a publish software cannot reclaim words until the result bus moves. A consumer that holds results until a route change completes deadlocks with the host
     - Medium
     - The drain epoch is the admission epoch of the oldest context that has not finished its walk, or the commit epoch when every walk has finished. A finished lookup waiting on the result bus does not hold it back
     - ``lpm_drain_stalled``
   * - L2
     - Reset is asserted just before the clock edge at which a node commit writes a live word in place. A reset write enable can violate the macro's setup and leave the word mixed, and a reset address register, or a reset strobe that selects the address, can redirect the staged word to another live word with good parity, which gives wrong next hops with no flag
     - Medium
     - A commit whose write response had not been given when reset came may leave its addressed word undefined and is repeated by software. In the LPM engine the commit address, the staging words and the copy of the commit strobe that selects the node memory's address have no reset, so a reset drops only the chip and write enables and never redirects a write. The classifier resets its commit target and index in ``kac_reg``. Nothing is lost there, because its interface specification makes every RAM undefined after reset and software writes every word it uses again. The flow table writes every bucket word empty after each reset, so nothing in its memory survives a reset
     - ``lpm_reset_commit``, which fails if the node memory's address moves when reset falls in a write, with ``reset_mid_traffic`` for the classifier and ``flow_empty`` for the flow table
   * - L3
     - Two planned format checks could never fire. A 3-bit count cannot exceed seven, and an 11-bit pointer cannot pass 2,048 words. Their tests could not be written and mutants on them would survive
     - Low
     - The count check was dropped. The pointer-range check follows the ``NodeWords`` parameter and exists only when the node memory is smaller than the pointer space, as in the 512-word layout build. The kind against the level is checked in every build
     - ``lpm_format_kind``, ``lpm_format_ptr`` (512-word testbench), ``tb_kac_lpm_node`` (both sizes)
   * - L4
     - Half-full trees need about 2,700 words and exactly seven levels at 4,096 prefixes, so the claim that 4,096 prefixes fit in 2,048 words through any update sequence depends on the table builder repacking
     - Medium
     - The table builder merges three sibling leaves that hold at most 16 intervals into two and rewrites their parent, which needs two free words. Without such siblings the tree is dense enough to fit
     - ``lpm_update_long``, which checks the word count and depth after every update
   * - L5
     - The cell estimate left out the parity tree and the read multiplexers of the node memory. With them it is about 15,000 cells against 20,000, and a 128-bit compare after the macro output leaves about 1 ns of slack at 320 MHz
     - Low
     - The estimate was corrected. No change to the plan
     - ``make synth``, cells per unit and slow-corner slack of ``kac_lpm_top``

Flow table
----------

The plan of the flow table was reviewed once before its RTL was written, by a reviewer who had only the requirements and that plan, working ordinary operation, limits, errors and mode changes and recomputing the budgets. The findings below were fixed in the plan before the RTL was written. Test names are those of the flow table's verification plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Aging is on and a flush runs. Lookups keep hitting slots with a non-zero age and fill the eight-entry refresh queue. A lookup in its select stage cannot post its refresh and stalls while the next lookup's bucket is on the RAM output. Either the RAM is held for it and nothing drains the queue, a deadlock, or it is not and the next lookup compares against the update engine's word, a false miss or another flow's action
     - High
     - A lookup is granted its read only when the result queue and the refresh queue have an entry for it and for every lookup between the read and the select stage, so nothing after the read stalls. Refreshes are served between any two read-modify-writes, also inside a flush or a move chain
     - ``flow_f1``, and the assertions of ``kac_flow_match`` that every push finds room
   * - F2
     - Nine keys share one bucket pair and the kick bound is 16. The ninth insertion alternates between the two buckets, and after eight kicks every slot of both is on the path while the bound is not reached. A victim drawn again spins for ever, and the ``COMMAND`` write response, with the host bus behind it, never comes
     - High
     - The victim is the first valid, clean slot that is not on the path, in an order rotated by an LFSR. When no slot of a full bucket is off the path, the search ends with outcome full
     - ``flow_nine_keys``, ``flow_nine_keys_1024``, ``tb_kac_flow_upd``, and the assertion of ``kac_flow_upd`` that bounds a command's time
   * - F3
     - A flipped bit in one slot blocked every command on its bucket, because a command that met a bad slot wrote nothing. ``FLUSH``, ``INVALIDATE`` and ``DELETE`` could not remove it, and a flip first seen when a move read its bucket again stopped a chain half done, leaving a flow in two slots that a later ``DELETE`` removed only once
     - High
     - Parity is per slot. A bad slot is never a hit or a victim, every read-modify-write clears the bad slots of the words it writes as scrubs, and a started chain completes, copying a victim that has turned bad as read. The age has a parity slice of its own, so an age change copies every other slice with its parity
     - ``flow_f3_slices``, ``flow_f3_chain``
   * - F4
     - The plan laid the block out at 64 buckets per way, though the requirements allow reduced sizes only past 40,000 cells. The full-size data cycle (macro clock-to-output, the row multiplexers, wires across 48 macros, eight 300-bit compares and parity trees) would never be placed and timed. The LPM engine's plan made the same mistake with 512 node words
     - Medium
     - ``make pnr`` lays out the flow table and the LPM engine each whole at full size. If the flow table's data cycle fails, the RAM output is registered, within the latency budget
     - ``make synth`` of ``kac_flow_top`` at full size, and ``make pnr``. Neither layout has finished. The LPM engine at full size reached detailed routing, whose memory outgrew the machine. The flow table at full size did not finish global placement, and at 64 buckets per way, which the requirements allow past 40,000 cells, it was placed with its clock tree but did not finish global routing (see the README's known issues)
   * - F5
     - A flipped valid bit made the occupancy register drift for ever. Counting a scrubbed slot out when its valid was never set wraps the count below zero, and not counting it out leaves a freed flow counted
     - Medium
     - Valid is stored three times and read by majority. Parity is checked only in valid slots, and the occupancy changes only for slots whose majority valid was set. The slot stays within 352 bits (350)
     - ``flow_f5``

Flow table search after the first RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first RTL missed the capacity target (87.5% to 88.5% at a kick bound of 16), because its search took the first clean slot of each bucket as victim without reading the victim's other bucket. The search was changed to look one bucket ahead, and the new rules for the search and the moves had one review, by a reviewer who read only the interface specification and a model of the rules, and who recomputed the capacity, the number of reads and the command time. Its findings below were fixed in the specification before the update engine was changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F6
     - A path a0, b1, b2 in which the victim of b1 has turned bad. A refresh of b1 during the moves scrubs that slot, and the last victim is then written into the lowest slot of its other bucket whose valid is clear, which is the scrubbed slot. The next move overwrites it with the earlier victim, and the last victim's flow is lost
     - High
     - No read-modify-write scrubs a slot on the path of a running ``INSERT``. A free slot is one whose valid is clear and that is not the old slot of a victim on the path
     - ``flow_refresh_hole``, ``flow_refresh_search``, ``tb_kac_flow_upd`` and its assertion that no path slot is scrubbed
   * - F7
     - The rule that a victim scrubbed before its move leaves the slot that it would have taken empty kept both copies of an earlier victim that had already been copied, so a later ``DELETE`` removed one copy and the flow was still found
     - High
     - The rule is gone. A victim's slot is left as read from the step that takes it until its move, so every victim is moved
     - ``flow_refresh_hole``, ``flow_refresh_moves``, ``flow_refresh_path``
   * - F8
     - The draft said that a search reads at most four buckets for each victim. Each step but the first also reads its current bucket again, so a search reads up to 5 x ``KICK_BOUND`` - 1 words, and the time bound of a failed ``INSERT`` built on the draft's figure was too small
     - Medium
     - The specification gives 5 x ``KICK_BOUND`` - 1 reads and a command time bound derived from it
     - The generated-set tests, which count the reads of every ``INSERT``, the testbench's check of the command time bound on every command, and the assertions of ``kac_flow_upd`` on the reads of a search and on a command's time
   * - F9
     - A bad victim whose old bucket a later move writes was covered by two rules at once: every write scrubs the bad slots of its word, and a started chain copies a bad victim as read. The outcome depended on which move came first
     - Medium
     - A victim's slot is never scrubbed while it is on the path, and a bad victim keeps its bad body parity in its new slot, where the aging scan or a later write scrubs it
     - ``flow_refresh_hole``, ``flow_f3_chain``
