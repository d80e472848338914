Kerry-ACL LPM engine verification plan
======================================

The LPM engine is verified at the top level against a reference model written from the LPM engine interface specification. The model holds each table as a plain list of prefixes and finds the longest match by linear search, so it shares nothing with the trees that the engine walks. A Python table builder, also written from the specification, turns prefix lists into node words, root registers and copy-on-write update sequences. The testbench loads what the builder writes through the host port, sends keys, and checks every result against the model.

Testbench
---------

The testbench (``kac_lpm_tb``) is module-based SystemVerilog with tasks. It drives the block only through its ports and runs one test per simulation, chosen with ``+test=<name>``, on one case directory given with ``+case=<dir>``. Its parameter ``NodeWords`` is passed to the block. The default is 2,048, and ``make`` builds a second binary with 512 words for the tests that need a reduced node memory.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Role
   * - ``kac_lpm_tb``
     - Clock, reset, the block (``u_dut``), the host thread that carries out ``script.txt``, the key thread, the scoreboard, the reset and bus checks and the cycle watchdog
   * - ``kac_lpm_tests.svh``
     - The test bodies, included in ``kac_lpm_tb``
   * - ``kac_axil_master``
     - AXI4-Lite master shared with the classifier's testbench. Random valid delays, optionally split address and data, random ``bready`` and ``rready`` stalls, and an abort when reset comes. It checks that address and data are accepted together, that at most one write and one read are open, and that responses stay stable until taken
   * - ``kac_lpm_key_src``
     - Key source with random stalls and random tags
   * - ``kac_res_sink``
     - Result receiver with no back-pressure, random back-pressure, or long stalls
   * - ``kac_lpm_ref_pkg``
     - Reads the case files and keeps the model versions. Each version holds, per table, the list of (prefix, length, next hop) and the default next hop
   * - ``kac_lpm_tb_cover``
     - Cover points seen at the ports

Case files
----------

A case is a directory with two text files, ``script.txt`` and ``keys.txt``. ``python3 dv/scripts/kac_lpm_cases.py --out build/lpm_cases`` writes every case, and ``make lpm-cases`` runs it. Numbers are hexadecimal without a prefix unless noted, fields are separated by one space, and a line that starts with ``#`` is a comment.

``script.txt`` holds the host and model operations, which the host thread carries out in order.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Line
     - Action
   * - ``node <addr> <word>``
     - Stage the 1,044-bit word (261 digits, most significant first) in ``STAGE0`` to ``STAGE32`` and write ``COMMIT`` with the address. Staging registers that already hold the right part are not written again
   * - ``root <table> <value>``
     - Write ``ROOT<table>`` (table decimal, value 8 digits)
   * - ``add <table> <prefix> <len> <hop>``
     - Pending model change: add a prefix (32 digits, length decimal 0 to 128, next hop 4 digits)
   * - ``del <table> <prefix> <len>``
     - Pending model change: remove the prefix
   * - ``set <table> <prefix> <len> <hop>``
     - Pending model change: give the prefix a new next hop
   * - ``default <table> <hop>``
     - Pending model change: the table's default next hop
   * - ``publish``
     - The next ``node`` or ``root`` line is a publishing write. Every pending change takes effect with it as one new model version
   * - ``drain``
     - Read ``COMMIT_EPOCH`` as E, then read ``DRAIN_EPOCH`` until it has reached E
   * - ``free <addr> ...``
     - The words were reclaimed after the drain before. Each is overwritten with a word of all ones, which fails parity in every slice, so a lookup that still reads it fails the test
   * - ``stats <words> <depth0> ... <depth7>``
     - The builder's count of words in use (decimal) and each table's depth after an update. The test fails when the words exceed ``NodeWords`` or a depth exceeds 7
   * - ``expect_slverr``
     - The next ``node`` or ``root`` line must be answered SLVERR. The testbench then checks that the commit epoch, and for a root write the register, did not change
   * - ``mark <name>``
     - A named point. ``mark traffic`` ends the initial load of an update case and ``mark end`` closes the script. ``mark wrap`` asks the testbench to step the commit epoch with root rewrites that change nothing until the lines that follow cross 65,535. ``mark stall`` and ``mark release`` bound the stalled update of ``lpm_drain_stalled``, and ``mark reset_commit`` comes before each commit that ``lpm_reset_commit`` cuts with resets. ``mark reset`` in the case of ``lpm_reset_traffic`` is ignored, because that test picks its own reset point and rewrites the root registers itself

The initial load is the node lines, then for each table its ``add`` lines, a ``default`` line, ``publish`` and its root line.

``keys.txt`` holds one key a line as ``<table> <addr> <expect>``, with the table decimal, the address in 32 digits, and the expected outcome ``ok``, ``parity`` or ``format``. An ``ok`` key must return the model's longest match. A ``parity`` or ``format`` key reaches a corrupted or malformed node by the builder's own tree walk, and its result must be hit clear, the table's default next hop and that error flag alone.

Checks
------

The scoreboard records every accepted key with its tag, table, address, acceptance cycle and the newest model version in force. Every result must carry the tag of the oldest outstanding key and equal the model's outcome for one of the versions the key may see. Hit, next hop and both error flags are compared exactly.

The versions a key may see run from the one in force when it was accepted to the newest one issued when its result left. A version published by a ``COMMIT`` is in force for keys accepted after its write response. A version published by a root write is in force for keys accepted after the write's acceptance cycle. A key of that table accepted in or before that cycle must see the older version, because the root register is latched at acceptance. A root write of another table leaves the key's window open, so a later commit can still reach the key.

The test stops at once on any of the following:

* a result with no outstanding key, or with the wrong tag,
* a result dropped or changed before ``res_ready_i``,
* ``key_ready_o`` high with eight keys outstanding and no result leaving,
* any ready or valid output high while ``rst_ni`` is low,
* a host response other than the one expected, or a read value that differs from the register's known value,
* ``COMMIT_EPOCH`` different from the count of accepted commits and root writes since reset, or ``DRAIN_EPOCH`` ahead of it,
* a drain that does not complete within 5,000 reads.

At the end of every test the scoreboard waits for every result, then reads ``LOOKUPS``, ``HITS``, ``PARITY_ERRORS`` and ``FORMAT_ERRORS`` and compares them with its own counts since the last reset, and checks that ``DRAIN_EPOCH`` equals ``COMMIT_EPOCH``.

Tests
-----

Each test is run with ``make BUILD=<dir> run-<test>`` and reads the case of the same name without the ``lpm_`` prefix unless the table says otherwise. A test loads its case, sends every key with random key stalls (10%) and random result back-pressure (ready 60% of cycles), and checks every result. In an update case the keys are sent from ``mark traffic`` on, again and again until the script is done.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Test
     - Case
     - Checks
   * - ``lpm_regs``
     - ``regs``
     - ``ID``, ``VERSION``, ``PARAMS``, reset values, staging read-back, ``COMMIT`` reads zero, writes to read-only registers, SLVERR and zero data on unmapped and unaligned addresses, epoch steps on commits and root writes but not on staging or SLVERR writes, root register reserved bits, depth-0 lookups, then a small table and the counters. On the full-size build, so that ``PARAMS`` reads 2,048 and commits reach words 2,046 and 2,047
   * - ``lpm_regs_512``
     - ``regs``
     - As ``lpm_regs`` on the 512-word build, with write address and data offered in different cycles. Adds a ``COMMIT`` to words 512 and 0x7FF and root writes with pointers 512 and 0x7FF, each answered SLVERR with the commit epoch and the root register unchanged
   * - ``lpm_empty``
     - ``empty``
     - Every table at depth 0 with its own default next hop
   * - ``lpm_default_route``
     - ``default_route``
     - A /0 route alone in a table, the other tables empty
   * - ``lpm_host_route``
     - ``host_route``
     - /128 routes, with keys at, one below and one above each
   * - ``lpm_all_ones``
     - ``all_ones``
     - Prefixes that end at the all-ones address, and keys at it
   * - ``lpm_nested``
     - ``nested``
     - Prefixes nested up to eight deep
   * - ``lpm_adjacent``
     - ``adjacent``
     - Adjacent prefixes of equal and different lengths with equal and different next hops
   * - ``lpm_endpoints``
     - ``endpoints``
     - A random set with keys at every endpoint, one below and one above
   * - ``lpm_key_order``
     - ``key_order``
     - The used keys of every node out of ascending order, unused keys and slots random, and internal nodes with no key stacked above the roots of two tables. Every ``ok`` key must return the longest match, because the branch is a count. A flipped bit in an unused key and in an unused slot must give a parity error
   * - ``lpm_depths``
     - ``depths``
     - Table t at depth t, keys of all tables interleaved
   * - ``lpm_full_one``
     - ``full_one``
     - 4,096 prefixes in one table, keys shuffled
   * - ``lpm_full_eight``
     - ``full_eight``
     - 4,096 prefixes over eight tables, keys shuffled
   * - ``lpm_random``
     - ``random``
     - About 1,000 random prefixes over several tables, key stalls of 20% and result ready 50%
   * - ``lpm_backpressure``
     - ``random``
     - Result stalls of 200 to 600 cycles with no key stalls. Fails unless the bus was stalled with eight lookups outstanding and no key accepted for 32 cycles
   * - ``lpm_parity``
     - ``parity``
     - A flipped bit in each of the eight slices and in each parity bit, at several levels
   * - ``lpm_format_kind``
     - ``format_kind``
     - A wrong kind at each level 0 to 6 of depth-7 tables
   * - ``lpm_format_ptr``
     - ``format_ptr``
     - On the 512-word build: a selected child pointer of 512 or more, a ``COMMIT`` to word 512 and a root write with pointer 600, both SLVERR
   * - ``lpm_publish_root``
     - ``publish_root``
     - Each publish waits until eight keys are outstanding (result ready 30%). The table is then flipped between its old and new root, each flip a publish, until three root writes were accepted in the cycle of a key acceptance, ending on the new root
   * - ``lpm_publish_subtree``
     - ``publish_subtree``
     - A commit that rewrites a live internal node, issued with eight keys outstanding
   * - ``lpm_update_mix``
     - ``update_mix``
     - Random inserts, deletes and next-hop changes on about 1,000 prefixes under traffic, each published, drained and reclaimed
   * - ``lpm_epoch_wrap``
     - ``epoch_wrap``
     - Root rewrites that change nothing take the commit epoch to just below 65,535, so that the publish, drain and reclaim that follow cross the wrap. Fails unless a ``COMMIT_EPOCH`` read showed the wrap
   * - ``lpm_epoch_admission``
     - ``epoch_admission``
     - On an idle engine, a key of the depth-7 table is offered from two cycles before to two cycles after a root rewrite that changes nothing or a publishing commit that rewrites the root node, and ``DRAIN_EPOCH`` is read while the key walks. It must equal the key's admission epoch, which is the old epoch for a key accepted up to the cycle of the root write or of the commit's memory write (the cycle after the ``COMMIT`` is accepted), and the new one for a later key. Each commit has its own key, whose result differs between the old and the new table, and a key accepted after the ``COMMIT`` was accepted must return the new one. Fails unless a key met each kind of write in its stepping cycle and another came after it
   * - ``lpm_reset_traffic``
     - ``reset_traffic``
     - Reset with at least four keys outstanding, a result offered and a host access open. A key, a staging write and a ``COMMIT_EPOCH`` read are offered in the first cycle after reset, and the key must return a miss with next hop 0. The root registers are then rewritten under traffic, and the node memory must have kept the tables
   * - ``lpm_drain_stalled``
     - ``drain_stalled``
     - At ``mark stall`` the result bus is held until eight depth-7 lookups are outstanding and complete. The update between the marks then publishes, drains and reclaims with the bus still held, and at ``mark release`` the bus is released and every result checked. ``LOOKUPS``, ``HITS`` and both error counters are read before and after the stalled update and must count only the results that have left
   * - ``lpm_reset_commit``
     - ``reset_commit``
     - For each commit after a ``mark reset_commit``, which rewrites a live word, seven resets from 1 ns before the clock edge at which the write could first be accepted to after its response, in steps of half a cycle, alternating the new and the old word. After each reset every staging register must read back the staged word, the commit is repeated from it, the roots are rewritten, and 100 more results are checked. At each reset that falls in the commit's write cycle the node memory's address must not move while its write enable is high, and the test fails unless at least one such reset came while the read side presented another word
   * - ``lpm_update_long``
     - ``update_long``
     - A long random update sequence at 4,096 prefixes under traffic, with the word count and depths checked after every update
   * - ``lpm_root_then_commit``
     - ``root_then_commit``
     - Thirty rounds, each a root publish of table 1 followed at once by an in-place commit of the table 0 leaf that holds a /32 route, then one drain. Three quarters of the keys fall inside that route, and neither keys nor results are stalled. A table 0 key accepted before the root write may return the leaf written after it. Fails unless a result could see a publish that followed a root write of another table
   * - ``lpm_root_volley``
     - ``root_volley``
     - Twelve rounds, in each of which the new paths of all eight tables are written first, then the eight root writes follow back to back and one drain closes the round. Result ready 30%. Fails as ``lpm_root_then_commit`` does
   * - ``lpm_publish_burst``
     - ``publish_burst``
     - 150 random updates over eight tables, where a drain is kept only ahead of a reclaim, so that in-place commits follow each other with lookups still in flight from the one before
   * - ``lpm_parity_bits``
     - ``parity_bits``
     - Each of the 1,044 word bits flipped in a leaf of its own, with two keys aimed at each leaf. Leaves hold three results, so that most staging parts repeat from word to word and the load stays short
   * - ``lpm_all_lengths_d7``
     - ``all_lengths_d7``
     - Prefixes of every length 0 to 128 on one address, chains on address 0, on the all-ones address and on either side of 8000::, and siblings one bit apart at every length, with every table at depth 7. Keys at every endpoint, one below and one above it, one bit away from a prefix, and at both ends of the address space
   * - ``lpm_sparse_d7``
     - ``sparse_d7``
     - Tables of one or two prefixes built at depths 7, 6, 2 and 1, so that most nodes hold no key
   * - ``lpm_rewrite_storm``
     - ``rewrite_storm``
     - The first and the middle word of each level of four depth-7 tables are rewritten twelve times under traffic, alternately as the builder wrote them and as an equivalent word with one key stored twice, the keys out of order, random unused fields and random next hops in miss results. Each round also poisons 64 free words, and write address and data are delayed apart. Every result must match the unchanged tables
   * - ``lpm_throughput``
     - ``full_one``
     - 20,000 lookups, no stalls. Target at most 8.6 cycles per lookup
   * - ``lpm_throughput_d7``
     - ``depth7``
     - As above on a depth-7 table. Target 8.6
   * - ``lpm_latency_d7``
     - ``depth7``
     - One key at a time on an idle engine. Target at most 32 cycles from key acceptance to result valid, worst case over every key

Throughput is the number of cycles from the first key accepted to the last result, divided by the number of lookups. A performance test prints one line per figure, such as ``FIGURE lpm_throughput cycles_per_lookup=5.00 target<=8.6``, with ``MISSED`` appended when the target is not met. It then finishes its other checks and fails with the reason ``missed target``.

Cover points
------------

Every point below is counted by one concurrent cover written with ``KAC_COVER``. The cover sits in the unit that holds its state, or in ``kac_lpm_tb_cover`` when it is seen at the ports. A point name starts with its group (``lpm_flow_``, ``lpm_update_``, ``lpm_walk_``, ``lpm_err_`` or ``lpm_host_``), so it never clashes with a group of the classifier. ``make coverage`` merges the runs of every test above and of ``tb_kac_lpm_node`` and counts the points of each group in the tables below. It fails when a listed cover is not compiled or never hit, when ``kac_lpm_tb_cover`` holds a cover with a group prefix that the tables do not list, and when any other cover of the engine is never hit. A point that no test can hit must be moved into a table titled "Not hit" in this section, with its reason in the last column. No point is listed as not hit at present.

The LPM builds count coverage per instance, so each pass of a generate loop is a cover of its own, named with its scope and index (``gen_parity_cover[3].node_cover_slice``). A name with a range in braces stands for one point per value, and the cover in the same row takes the same value. ``node_cover_pointer_range`` exists only when ``NodeWords`` is below 2,048, so it is compiled in the 512-word build and in ``tb_kac_lpm_node`` alone. Note that a test that fails stops at ``$fatal`` and writes no coverage.

.. list-table:: LPM flow control
   :header-rows: 1
   :widths: 24 30 14 16 16

   * - Point
     - Condition
     - Unit
     - Cover
     - Hit by
   * - ``lpm_flow_ring_full``
     - Eight keys are outstanding at the ports
     - ``kac_lpm_tb_cover``
     - ``lpm_flow_ring_full``
     - ``lpm_drain_stalled``
   * - ``lpm_flow_ring_wrap``
     - A key is taken into the last context of the ring
     - ``kac_lpm_ctx``
     - ``ctx_ring_wrap``
     - every test
   * - ``lpm_flow_all_done_stalled``
     - Every context holds a finished lookup while ``res_ready_i`` is low
     - ``kac_lpm_ctx``
     - ``ctx_all_done_stalled``
     - ``lpm_drain_stalled``
   * - ``lpm_flow_stalled_all_complete``
     - Eight keys are outstanding, a result is offered and not taken, and no key was accepted for 32 cycles
     - ``kac_lpm_tb_cover``
     - ``lpm_flow_stalled_all_complete``
     - ``lpm_backpressure``, ``lpm_drain_stalled``
   * - ``lpm_flow_reset_in_flight``
     - Reset is asserted with keys outstanding
     - ``kac_lpm_tb_cover``
     - ``lpm_flow_reset_in_flight``
     - ``lpm_reset_traffic``, ``lpm_reset_commit``

.. list-table:: LPM update
   :header-rows: 1
   :widths: 24 30 14 16 16

   * - Point
     - Condition
     - Unit
     - Cover
     - Hit by
   * - ``lpm_update_commit_at_grant``
     - A commit writes the word that is granted a read in the same cycle
     - ``kac_lpm_walk``
     - ``walk_commit_on_grant``
     - ``lpm_update_mix``, ``lpm_update_long``
   * - ``lpm_update_commit_at_data``
     - A commit writes the word whose read data is returned in the same cycle
     - ``kac_lpm_walk``
     - ``walk_commit_on_data``
     - ``lpm_update_mix``, ``lpm_update_long``
   * - ``lpm_update_commit_at_step``
     - A commit writes the word whose step is taken in the same cycle
     - ``kac_lpm_walk``
     - ``walk_commit_on_step``
     - ``lpm_update_mix``, ``lpm_update_long``
   * - ``lpm_update_root_write_at_key``
     - A root write is accepted in the cycle of a key acceptance
     - ``kac_lpm_tb_cover``
     - ``lpm_update_root_write_at_key``
     - ``lpm_publish_root``
   * - ``lpm_update_drain_moves_stalled``
     - The drain epoch changes while a result waits with ``res_ready_i`` low
     - ``kac_lpm_ctx``
     - ``ctx_drain_moves_stalled``
     - ``lpm_drain_stalled``
   * - ``lpm_update_epoch_wrap``
     - The commit epoch steps from FFFF to 0
     - ``kac_lpm_reg``
     - ``epoch_wrap``
     - ``lpm_epoch_wrap``
   * - ``lpm_update_epoch_read_wrap``
     - A ``COMMIT_EPOCH`` read returns less than the one before
     - ``kac_lpm_tb_cover``
     - ``lpm_update_epoch_read_wrap``
     - ``lpm_epoch_wrap``

.. list-table:: LPM walk
   :header-rows: 1
   :widths: 24 30 14 16 16

   * - Point
     - Condition
     - Unit
     - Cover
     - Hit by
   * - ``lpm_walk_depth_{0..7}``
     - A result is returned for a key whose table has this depth, taken from the root writes seen at the port
     - ``kac_lpm_tb_cover``
     - ``g_depth[{0..7}].lpm_walk_depth_returned``
     - ``lpm_depths``
   * - ``lpm_walk_internal_branch_{0..7}``
     - An internal node with good parity selects this branch
     - ``kac_lpm_node``
     - ``gen_branch_cover[{0..7}].node_cover_internal``
     - ``lpm_endpoints``, ``lpm_random``
   * - ``lpm_walk_leaf_branch_{0..7}``
     - A leaf with good parity selects this branch
     - ``kac_lpm_node``
     - ``gen_branch_cover[{0..7}].node_cover_leaf``
     - ``lpm_endpoints``, ``lpm_random``

.. list-table:: LPM errors
   :header-rows: 1
   :widths: 24 30 14 16 16

   * - Point
     - Condition
     - Unit
     - Cover
     - Hit by
   * - ``lpm_err_slice_{0..7}``
     - A node word is read with a parity error in this slice
     - ``kac_lpm_node``
     - ``gen_parity_cover[{0..7}].node_cover_slice``
     - ``lpm_parity``, ``tb_kac_lpm_node``
   * - ``lpm_err_kind_last``
     - A word at the last level of its table is not a leaf
     - ``kac_lpm_node``
     - ``node_cover_kind_last``
     - ``lpm_format_kind``, ``tb_kac_lpm_node``
   * - ``lpm_err_kind_above``
     - A word above the last level is not an internal node
     - ``kac_lpm_node``
     - ``node_cover_kind_above``
     - ``lpm_format_kind``, ``tb_kac_lpm_node``
   * - ``lpm_err_pointer_range``
     - An internal node selects a child pointer at or above ``NodeWords``
     - ``kac_lpm_node``
     - ``node_cover_pointer_range``
     - ``lpm_format_ptr``, ``tb_kac_lpm_node``
   * - ``lpm_err_parity_over_format``
     - A word with a parity error also has a wrong kind or pointer, and only parity is reported
     - ``kac_lpm_node``
     - ``node_cover_parity_wins``
     - ``lpm_parity``, ``tb_kac_lpm_node``
   * - ``lpm_err_parity_result``
     - A result leaves with the parity flag
     - ``kac_lpm_tb_cover``
     - ``lpm_err_parity_result``
     - ``lpm_parity``
   * - ``lpm_err_format_result``
     - A result leaves with the format flag
     - ``kac_lpm_tb_cover``
     - ``lpm_err_format_result``
     - ``lpm_format_kind``, ``lpm_format_ptr``

.. list-table:: LPM host
   :header-rows: 1
   :widths: 24 30 14 16 16

   * - Point
     - Condition
     - Unit
     - Cover
     - Hit by
   * - ``lpm_host_commit_range``
     - A ``COMMIT`` write with an address at or above ``NodeWords``
     - ``kac_lpm_reg``
     - ``error_commit_range``
     - ``lpm_format_ptr``
   * - ``lpm_host_root_range``
     - A root write with a pointer at or above ``NodeWords``
     - ``kac_lpm_reg``
     - ``error_root_range``
     - ``lpm_format_ptr``
   * - ``lpm_host_unaligned_write``
     - A write to an unaligned address
     - ``kac_lpm_reg``
     - ``error_unaligned_write``
     - ``lpm_regs``
   * - ``lpm_host_unmapped_write``
     - A write to an aligned address that holds no register
     - ``kac_lpm_reg``
     - ``error_unmapped_write``
     - ``lpm_regs``
   * - ``lpm_host_unaligned_read``
     - A read from an unaligned address
     - ``kac_lpm_reg``
     - ``error_unaligned_read``
     - ``lpm_regs``
   * - ``lpm_host_unmapped_read``
     - A read from an aligned address that holds no register
     - ``kac_lpm_reg``
     - ``error_unmapped_read``
     - ``lpm_regs``
   * - ``lpm_host_read_write_together``
     - A read and a write are accepted in the same cycle
     - ``kac_lpm_reg``
     - ``host_read_write_together``
     - ``lpm_reset_traffic``
   * - ``lpm_host_read_at_commit``
     - A read is accepted in the cycle of a commit
     - ``kac_lpm_reg``
     - ``host_read_during_commit``
     - ``lpm_regs``
   * - ``lpm_host_write_held``
     - A write is offered while the previous write still waits for its response
     - ``kac_axil_slave``
     - ``axi_write_held``
     - ``lpm_regs``

``lpm_regs`` reaches ``lpm_host_read_at_commit`` by starting a read zero to three cycles after each of four ``COMMIT`` writes, and ``lpm_host_write_held`` by offering a staging write in the cycle after a ``COMMIT`` write is accepted, before its response. The classifier's ``regs`` test does the same for its own commit.

The other covers of the engine (``ctx_ring_full``, ``ctx_depth_zero_key``, ``walk_all_walking``, ``walk_ram_busy``, ``walk_depth_done`` for depths 1 to 7, ``host_commit``, ``host_root_write``, ``host_last_stage_write`` and ``axi_read_write_together``) are counted as a total and must be hit as well.

``kac_lpm_tb_cover`` and the scoreboard also count some points, and the following tests fail when their point was never hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Points
   * - ``lpm_backpressure``
     - ``lpm_flow_stalled_all_complete``
   * - ``lpm_drain_stalled``
     - ``lpm_flow_ring_full``, ``lpm_flow_stalled_all_complete``
   * - ``lpm_publish_root``
     - ``lpm_update_root_write_at_key``
   * - ``lpm_epoch_wrap``
     - ``lpm_update_epoch_read_wrap``
   * - ``lpm_reset_traffic``
     - ``lpm_flow_reset_in_flight``
   * - ``lpm_depths``
     - ``lpm_walk_depth_0`` to ``lpm_walk_depth_7``
   * - ``lpm_parity``, ``lpm_key_order``, ``lpm_parity_bits``
     - ``lpm_err_parity_result``
   * - ``lpm_format_kind``, ``lpm_format_ptr``
     - ``lpm_err_format_result``
   * - ``lpm_regs_512``
     - Write address and data offered in different cycles, counted by the testbench
   * - ``lpm_root_then_commit``, ``lpm_root_volley``
     - A result whose versions ran past a root write of another table to a later publish, counted by the scoreboard

Proofs
------

``make formal`` runs two SymbiYosys proofs of the engine by k-induction with the bitwuzla engine, each with a cover task. Each property is also a concurrent assertion of the unit that runs in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Proof
     - Size
     - Properties
   * - ``kac_lpm_ctx``
     - Eight contexts, the full unit
     - Every admitted key leaves exactly once, in admission order, with its own tag, result and flags. ``key_ready_o`` is high exactly when a context is free, and the result bus holds until the handshake. The drain epoch is the admission epoch of the oldest walking context, or the commit epoch when none walks. The walk is a free input, except that a walk ends within 106 cycles, which the walk proof shows
   * - ``kac_lpm_walk``
     - Eight contexts, four node words
     - Every started walk ends exactly once after exactly its depth in reads, with the last read flagged. At most one memory access is granted a cycle, never with a commit, and always to the ready context nearest the head. A walk of depth D that starts while older walks still owe G reads ends within (9D + 3G + 1) / 2 cycles, at most 105. The compare stage is modelled by assumptions on its step timing, and commits come at most once in three cycles

The cover tasks reach a full ring, a ring wrap, every context done with the result bus stalled, a commit in the cycle a read of the same word would be granted, and a depth-7 walk that waited on a commit and on an older walk.

Mutants
-------

``make mutants`` runs the engine's rows (M33 to M62) as the section "Mutants" of the Kerry-ACL verification plan describes. M41 sets the reset value of ``last_q`` in ``kac_lpm_node`` to one and survives its test, because ``last_q`` is reloaded on every clock and each use of it is gated by ``valid_q``, which resets to zero. The row names the proof ``dv/mutants/equiv/kac_lpm_node_last.eqy``, which ``make mutants`` runs. It compares the whole unit, matched at its ports only, by PDR in about 15 s on one core. Its harness (``kac_lpm_node_sizes.sv``) holds the unit at the full 2,048 node words and at the 512 words of the 512-word tests, where the pointer range check also reads ``last_q``.

Gate level
----------

``make gate-lpm-test`` runs ``lpm_depths`` on the full-size netlist of ``make synth`` in Verilator with the ASAP7 cell models and the project's macro models. ``make gate-lpm-reset`` starts the same netlist from unknown state in Icarus and checks that every control output is known, and low during reset, and that a key and host accesses in the first cycle after each of two resets are handled. Neither runs in CI.

Running a test
--------------

To run one test by hand from the repository root, use for example::

   build/lpm/obj/Vkac_lpm_tb +verilator+rand+reset+2 +verilator+seed+1 +test=lpm_random \
     +case=build/lpm_cases/random +shuffle +key_stall=20 +sink_ready=50

Other plusargs are ``+max_cycles=<n>`` (default 5,000,000), past which the watchdog fails the test, ``+axi_fast``, which removes the host stalls, ``+axi_split``, which delays write address and data apart, and ``+perf``, ``+figure``, ``+target`` and ``+lookups`` for the performance tests. ``dv/tb/lpm_tests.mk`` gives each test its case and plusargs.

Readings of the specification
-----------------------------

Where the interface specification leaves room, the testbench takes the following readings.

* A key accepted in the cycle of a root write of its own table uses the old root register, so it may not see any version published by that write or later. A root write of another table does not limit the versions the key may see.
* A lookup that reaches a poisoned word after its drain is a fault of the block, because the drain epoch must not reach the publish epoch while such a lookup is still reading.
* ``key_ready_o`` may be high with eight keys outstanding only in a cycle where a result leaves.
* The staging registers keep their contents across a reset. After a staging write cut off by reset the testbench stages every part again.

Not covered
-----------

The cases never publish twice into one subtree within one drain where the first publish frees words, because the specification leaves that result undefined. Publishes that free no word follow each other without a drain in ``lpm_publish_burst``. The pointer-range format check cannot fire in the 2,048-word build, so it is tested only on the 512-word build.
