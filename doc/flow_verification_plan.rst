Kerry-ACL flow table verification plan
======================================

The flow table (``kac_flow_top``) is verified at the top level against a reference model written from the Kerry-ACL flow table interface specification. The model keeps the installed flows as a plain map from table ID and masked key to the flow, and it knows nothing of slots or cuckoo moves. Where a test needs to know where a flow is placed, a Python case generator predicts it from the placement rules of the specification and writes the expected outcome, moves and position into the case. The update engine (``kac_flow_upd``), the only writer of the flow memory, also has a testbench of its own.

Testbench
---------

The testbench (``kac_flow_tb``) is module-based SystemVerilog with tasks. It drives the block through its ports and runs one test per simulation, chosen with ``+test=<name>``. Its parameter ``Buckets`` is passed to the block. ``make`` builds it twice, at the product size of 1,024 buckets per way and at 16 buckets per way for the tests that fill buckets, force collisions or need short aging sweeps. Each test starts with a reset of eight cycles, waits for the init sweep and checks ``ID``, ``VERSION`` and ``PARAMS``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Role
   * - ``kac_flow_tb``
     - Clock, reset, the block (``dut``), the scoreboard, the command tasks that check each outcome against the model, the whole-table read-back, fault injection, the reset and port checks and the cycle watchdog
   * - ``kac_flow_tests.svh``
     - The directed test bodies, included in ``kac_flow_tb``
   * - ``kac_flow_gen_tests.svh``
     - The case file reader, the script runner, and the tests on generated sets, the target tests among them
   * - ``kac_flow_ref_pkg``
     - The reference model (see Reference model)
   * - ``kac_crc_pkg``
     - The testbench's own byte-wise CRC-32. Each test first checks it against the check value 0xCBF43926 of the string "123456789"
   * - ``kac_axil_master``
     - AXI4-Lite master shared with the other testbenches. Valid delays of 0 to 3 cycles with write address and data offered together, ``bready`` and ``rready`` high on 70% of cycles, random strobes and protection bits, and an abort when reset comes. It fails the test when address and data are accepted in different cycles, when a second write or read is accepted while one is open, or when a response changes before it is taken. ``+axi_fast`` removes the delays and stalls. A test can draw the address and data delays apart (``split_writes``) or set each one to a fixed number of cycles (``aw_delay_set``, ``w_delay_set``)
   * - ``kac_key_src``
     - Key source shared with the other testbenches, with random stalls (``+key_stall``, default 10%) and incrementing tags. The tests choose every key
   * - ``kac_res_sink``
     - Result receiver that is always ready (``+sink_always``), ready on a random share of cycles (``+sink_ready``, default 60%), or ready in bursts between long stalls

Commands, settings, checks and fault injection run one at a time in a single harness process. ``EVICT`` is read by a second process, so that reports can be taken while a command runs.

A few tests watch internal signals of ``kac_flow_top`` to place their stimulus in time or to count an event. ``flow_hash`` reads the bucket pair on the front end's read request (``u_front.req_o``). ``flow_hit_before_step``, ``flow_f3_chain``, ``flow_refresh_search``, ``flow_refresh_moves``, ``flow_refresh_hole`` and ``flow_refresh_path`` watch the update engine's requests and grants (``upd_req``, ``upd_gnt``) and the lookup grant (``lookup_req_valid``, ``lookup_req_ready``). The tests on generated sets count the bucket words that the engine reads during each ``INSERT`` from the same requests. ``flow_f1`` watches the refresh queue level (``refresh_count``), and the last four tests wait for it to reach zero before they check the table. Fault injection and the read-back at 1,024 buckets reach the RAM arrays behind ``kac_ram_sp``. Expected values still come from the model or the case files.

Case files
----------

The tests on generated sets read a case directory under ``build/flow_cases``. ``make flow-cases`` runs ``python3 dv/scripts/kac_flow_cases.py --out build/flow_cases``, which writes all of them, and you can name cases after ``--out`` to write only those. The seeds are fixed, so each run writes the same files. Each directory holds ``script.txt`` and, where the case has them, ``keys.txt`` and ``hash.txt``.

The generator uses ``dv/scripts/kac_flow_sets.py``, written from the interface specification (sections Keys and tables, Hash, Commands, and Cuckoo search and moves). It holds the key fields and their IPv4 mask, the hash through ``zlib.crc32``, realistic flow sets, and a placement model of the bucket pairs. The model places a flow as ``INSERT`` does without moves and runs the cuckoo search, with its look one bucket ahead, in a candidate order drawn by the caller, because the design's LFSR cannot be seen from outside. The model can also mark a slot bad. The search then neither takes it as a candidate nor counts it as free, ``INSERT`` takes it as a free slot of its own pair, and every write of its bucket clears it, except a move's write while the slot is that of a victim not yet moved. Such a victim is moved with its bad parity. A key is forced onto chosen buckets by solving for the 32 bits of its source address field at key bits 199:168, which the IPv4 mask keeps.

A realistic set has a few servers in each table, each offering one to three common services, and many clients. Four connections in five run from client to server. IPv4 clients come from the private ranges and from random space, and IPv6 addresses from 2001:db8::/32. The eight tables get a random mix of key types with two to five IPv6 tables, and 5% of the flows are static.

Every case is checked as it is written. The hash message layout, the IPv4 mask and the bucket bits are checked against known answers first. Forced keys must land on their buckets, each forced chain must have its stated length whatever candidate order the LFSR gives (64 trials with random orders), each lookahead path must have its length and exit flow for every start slot of its steps, the kick-bound chains must fail by the bound and the ninth of the nine keys by running out of candidates, and the predicted table must hold each flow once, in one of its two buckets. A failed check stops the script with a non-zero exit.

Fields are separated by one space and a line that starts with ``#`` is a comment. Tables, ways, buckets, slots and counts are decimal. Keys are 74 hexadecimal digits, most significant first, as sent on the key bus or staged in ``STAGE_KEY0`` to ``STAGE_KEY9``. An IPv4 key may carry noise in the address bits that its table ignores. Actions and flow IDs are 4 hexadecimal digits.

``script.txt`` holds the host operations, which the test runs in order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Action
   * - ``buckets B``
     - The case is for a build with B buckets per way. Always the first line. The test fails when the build has another size
   * - ``table T TYPE DEFAULT``
     - Write ``TABLE<T>`` with key type ``ipv4`` or ``ipv6`` and the default action
   * - ``kick N``
     - Write ``KICK_BOUND`` with N
   * - ``insert T KEY ACTION FLOW STATIC OUTCOME MOVES WAY BUCKET SLOT``
     - Run ``INSERT``. OUTCOME is ``inserted``, ``updated``, ``full`` or ``any`` (inserted or full). MOVES is the moves field of ``STATUS``, and WAY BUCKET SLOT the position in ``RESULT_POS``. A ``-`` in any of these four fields leaves it open, where the rules leave it to a candidate order drawn by the LFSR or to cuckoo moves earlier in the load
   * - ``delete T KEY OUTCOME WAY BUCKET SLOT``
     - Run ``DELETE``, outcome ``deleted`` or ``not_found``
   * - ``search T KEY OUTCOME WAY BUCKET SLOT``
     - Run ``SEARCH``, outcome ``found`` or ``not_found``
   * - ``count WAY BUCKET N``
     - The bucket holds N valid slots. The test reads its four slots with ``READ`` and counts the valid, clean ones
   * - ``flush``
     - Run ``FLUSH_ALL``
   * - ``snapshot``
     - Read every slot of the table, with ``READ`` on builds of up to 64 buckets and from the RAM arrays otherwise
   * - ``unchanged``
     - Read every slot again and compare it with the last snapshot
   * - ``watch T KEY``
     - Send this key again and again, one a cycle with the other watched keys, while the next ``insert`` line runs. The list is cleared after that insert
   * - ``mark NAME [N]``
     - A point that the test acts on (below)

``mark chain N`` comes before the lines that build a forced chain of N victims, whose last ``insert`` line is the one that moves. In case ``refresh_path``, ``mark round N`` starts a round with timing N, ``mark bad``, ``mark exit`` and ``mark refresh`` name the flow of the next ``insert`` line, ``mark age`` is where the flows are aged once, ``mark command`` comes before the ``insert`` line that the test runs under its own flips and hits, and ``mark scrub`` is where the test clears the moved bad copy. ``mark traffic`` is where a test may start its keys while the rest of the script runs. ``mark fill N`` starts ``insert`` lines that run only until the table holds N flows, and the rest of them up to the next mark are skipped. The test fails when the fill ends short of N. ``mark measure`` starts the pairs of a deletion and an insertion that the target tests time.

``keys.txt`` holds lookup keys, one a line, as ``T KEY EXPECT ACTION FLOW``. EXPECT is ``hit`` or ``miss``, ACTION the flow's action or the table's default action, and FLOW the flow ID or ``0000``. The expectation holds for the table as it stands at the first ``traffic``, ``fill`` or ``measure`` mark, or at the end of the script when there is none. A miss key is never the key of any flow of the case. Half the keys of the realistic sets hit installed flows. A miss is a flow's key with one source-port bit flipped, a flow's key in another table of the same key type, or a new connection.

``hash.txt`` holds hash vectors, one a line, as ``T TYPE KEY WAY0 WAY1``. WAY0 and WAY1 are the way-0 and way-1 buckets of the key under that key type, for the case's bucket count. A TYPE other than the table's current setting asks for a ``TABLE`` write before the key is sent.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Case
     - Buckets
     - Contents
   * - ``hash_16``, ``hash_1024``
     - 16, 1,024
     - 512 vectors. For each table under both key types, the empty key, the all-ones key, a single bit at each field edge (bits 0, 7, 8, 23, 24, 39, 40, 71, 72, 167, 168, 199, 200 and 295), 12 random keys and 4 IPv4 keys with noise in the ignored bits. Each table changes its key type once
   * - ``placement``
     - 16
     - 24 keys forced onto one way-0 bucket, each with one of three way-1 buckets, and 16 onto one way-1 bucket, each with one of two way-0 buckets. 240 insertions, updates, deletions and searches, none of which needs a move, with all positions predicted. Bucket counts at the end, and a key for each flow of the pool
   * - ``chains``
     - 16
     - Forced chains of 0 to 16 victims at the default kick bound, then of 5 victims at bound 5 and of 1 at bound 1, with a flush after each. Each chain ends with its insertion, the counts of the buckets along the path and a ``SEARCH`` of the new flow
   * - ``kick_bound``
     - 16
     - Chains one victim longer than the kick bound (17 at 16, 6 at 5 and 2 at 1). Each insertion is full, a snapshot around it must show the table unchanged, and a ``SEARCH`` must not find the flow
   * - ``lookahead``
     - 16
     - Paths that only the look one bucket ahead finds. In four rounds the new flow's way-0 bucket holds one flow whose other bucket has a free slot, at each slot in turn, among three whose other bucket is full, and a fifth round runs at kick bound 1. In five more rounds every flow of that bucket goes to one full way-1 bucket, which holds the one flow with room, the last at kick bound 2. Each insertion must make exactly one or two moves, the flow with room must move into the free slot, and the counts of the buckets and two searches follow
   * - ``refresh_path``
     - 16
     - Twelve rounds of a path A, B, Y. Every flow of the new flow's way-0 bucket A goes to B. B holds, in a random order, a flow that the test makes bad before the command, the exit flow, whose other bucket Y has one free slot, and two non-static flows whose other bucket is full. The model, with the bad slot marked, must give two moves with the exit flow last for every start slot of both steps. After the insertion the script expects Y and B to hold three clean flows each (the exit flow is then a bad copy), ``SEARCH`` of the exit flow and of the bad flow to return not found, and, after ``mark scrub``, the new flow to be found in A
   * - ``nine_keys_16``, ``nine_keys_1024``
     - 16, 1,024
     - Eight flows placed alternately in one bucket pair, then a ninth on the same pair, which must be full at kick bounds 16 and 31 with the table unchanged. Counts of four and four, a ``SEARCH`` of the ninth flow, and each of the nine keys looked up twice
   * - ``chain_lookups``
     - 1,024
     - Six chains of 16 victims at the default bound and two of 31 at bound 31, side by side. Each insertion has all flows of its path buckets and of the new flow's way-1 bucket watched
   * - ``realistic``
     - 1,024
     - 3,000 realistic flows and 6,000 keys, then after ``mark traffic`` 900 commands: deletions, action updates, new flows and searches
   * - ``load90``
     - 1,024
     - 6,963 flows (85% of 8,192), then ``mark fill 7373`` (90%) with 1,200 spare flows and outcome ``any``, 20,000 keys of which half hit flows of the first part, then ``mark measure`` and 1,500 pairs of a deletion of a first-part flow and an insertion of a new one
   * - ``capacity_0`` to ``capacity_3``
     - 1,024
     - 8,704 distinct realistic flows each, with three to six servers per table, each insertion with outcome ``any``. The generator prints where its own model with random victims first fails, as an estimate only

Reference model
---------------

``kac_flow_ref_pkg`` is written from the interface specification. It holds:

* the installed flows, keyed by table ID and masked key, each with its action, flow ID, static flag, a mark for a flow whose slot a fault has made bad, and the window of cycles in which its last hit or its insertion took place,
* the key type and default action of each table, and the kick bound,
* the aging settings, the smallest limit and period in force since reset, and the cycle of the last change,
* the eviction reports it expects for flows that a command or the read-back found missing,
* its own counts of lookups, hits, parity results, insertions, failed insertions, deletions and evictions.

It masks keys as the specification does, and it gives the bucket pair from the testbench CRC. The testbench uses the pair to check positions, to track injected faults and to draw keys for chosen buckets. The model does not predict the bucket or slot that a flow takes, nor where a cuckoo path moves it.

Results
~~~~~~~

The scoreboard records every accepted key with its tag, its acceptance cycle and the answers it may see. Every result must carry the tag of the oldest outstanding key, so that each key gets exactly one result, in key order. Hit, action and flow ID must equal one of the key's answers, and no result bit may be unknown. A key may see the following answers:

* the model's answer when the key was accepted, which is a hit with the flow's action and flow ID or a miss with the table's default action and flow ID zero,
* while a command changes a flow, from its ``COMMAND`` write to its response, the result of the command as well. ``INSERT`` adds the new or updated flow, ``DELETE`` and ``INVALIDATE`` a miss for their flow, ``FLUSH_TABLE`` a miss for any key of the table and ``FLUSH_ALL`` a miss for any key. Keys outstanding when the write is issued get the new answer too, and the model takes the change at the response,
* while a ``TABLE`` write is open, the answers under the new key type and a miss with the new default action for keys of that table, and a miss with the new default action for its outstanding keys,
* a miss with the default action for a non-static flow once aging may have evicted it (see Aging and evictions),
* a miss for a flow whose slot a fault has made bad.

Flows carried along a cuckoo path keep their single answer, so a lookup that misses a moved flow fails the test. The parity flag may be set only with a miss, and only when a bad slot lay in the key's buckets at some time between its acceptance and its result. It must be set on a miss when a bad slot that is not in doubt lay in the buckets from the key's acceptance to its result and no hit was possible.

The test also stops on any of the following:

* a result with no outstanding key,
* a result dropped or changed before ``res_ready_i``,
* a key accepted less than B + 1 cycles after reset, inside the init sweep,
* any ready or valid output high while ``rst_ni`` is low, from the first clock edge after it falls,
* a host response other than the one expected, or a host protocol error,
* no end within ``+max_cycles`` cycles.

Commands
~~~~~~~~

Each command is issued by a task that stages only the staging registers whose contents change, writes ``COMMAND``, and reads ``STATUS``, ``RESULT_POS`` and, after a found ``SEARCH`` or a ``READ``, the read-back registers. The task then compares them with the model.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Command
     - Checks
   * - Every command
     - The response comes within max(10 B + 1, 60 x ``KICK_BOUND`` + 12) + 12 cycles of the acceptance of the ``COMMAND`` write, counted to the first cycle of ``s_axi_bvalid_o``, for every write accepted after the init sweep. ``STATUS`` has busy clear after the response, its reserved bits zero and the code of the command written. Its moves field is zero unless the outcome is inserted, and the bad-slot bit is as predicted from the injected faults where they are known. The valid bit of ``RESULT_POS`` is set for inserted, updated, deleted and found and clear otherwise, its bucket is below B and its reserved bits are zero
   * - ``INSERT``
     - Updated when the model holds the flow, inserted or full otherwise, with at most ``KICK_BOUND`` moves and the position in one of the key's two buckets. In ``flow_random16`` an insertion may not be full below half load
   * - ``DELETE``
     - Deleted when the model holds the flow and not found otherwise, with the position in one of the key's buckets
   * - ``SEARCH``
     - Found or not found as in the model. The read-back must hold the table ID, the masked key, the action, flow ID and static flag of the model, all three valid copies, clean set and an age parity that matches the age
   * - ``READ``
     - Done. The valid bit must be the majority of the three copies, clean never set without valid, and the bad-slot bit equal to valid and not clean. A clean slot must hold a model flow with its fields, in one of its buckets
   * - ``INVALIDATE``
     - Done. The slot is read with ``READ`` first, and the model drops the flow it held. A bad slot that it clears counts as a scrub
   * - ``FLUSH_TABLE``, ``FLUSH_ALL``
     - Done. The model drops the flows of the table, or all of them

Where the injected faults are known, ``SCRUB_POS`` is checked after each write that scrubs. It must name the first bad slot of the write, way 0 before way 1 and then by slot, and for a flush the first bad slot of the highest bucket index that held one.

Whole-table read-back
~~~~~~~~~~~~~~~~~~~~~

Tests read back the whole table at chosen points and at their end, while no command runs. On builds of up to 64 buckets each slot is read with ``READ`` through the host port. At 1,024 buckets the RAM arrays are read directly at a falling clock edge. The read-back checks that:

* every valid slot has all three valid copies set, and every empty slot is all zeros,
* every clean slot holds a model flow with its action, flow ID and static flag, in one of its two buckets, and no flow is held twice,
* a bad slot appears only where a fault was injected, or in the next bucket of the chain for a victim that was moved bad,
* every model flow is present, unless aging may have taken it, in which case its report is expected later,
* ``OCCUPANCY`` equals the number of valid slots read while aging is off and no injected fault is in doubt, and lies between the model's bounds otherwise.

Aging and evictions
~~~~~~~~~~~~~~~~~~~

While aging runs, tests read ``EVICT`` every few tens of cycles and at their end. A report must match an installed, non-static flow of that table and flow ID that aging may have taken, or a flow that a command or the read-back already found missing. The report removes the flow from the model. A flow may be taken once (L - 1) x B x ``AGE_PERIOD`` cycles have passed since its last hit or insertion, where L is the aging limit. When the settings changed after that hit, the smallest limit and period in force since reset are used. A non-static flow that is not hit must be reported within L x B x (``AGE_PERIOD`` + 16) cycles of the latest of its last hit or insertion, the last move of any command and the last settings change, plus the cycles that commands ran in that time. ``flow_aging`` checks this deadline for every flow once a sweep.

Counters
~~~~~~~~

At the end of every test the testbench waits for the last result, takes the remaining eviction reports, and reads the counters. ``LOOKUPS``, ``HITS`` and ``PARITY_ERRORS`` must equal the scoreboard's counts since the last reset, and ``INSERTIONS``, ``FAILED_INSERTIONS`` and ``DELETIONS`` the outcomes of the commands. ``EVICTIONS`` must be at least the reports taken plus those still expected, and at most that number, or 24 more while aging is on (a full queue and the eight slots of one step). ``SCRUBS`` must be at least the scrubs the testbench knows of, and at most that number plus the bad slots in doubt. ``OCCUPANCY`` must be at most the model's count and at least that count less the bad slots in doubt and the flows that aging may have taken.

Fault injection
---------------

Faults are injected by flipping one bit of a slot in the RAM array behind ``kac_ram_sp`` (``u_mem.g_way[w].u_ram.mem``) at a falling clock edge. A flip of a bit below the valid copies in a valid slot makes it a bad slot. The model then marks the flow as damaged, so that its lookups must miss, ``SEARCH`` and ``DELETE`` must not find it, and an ``INSERT`` of its key writes it anew. Keys already in flight on that bucket pair may then see the parity flag, and keys of the flow may also see a miss. A flip of one valid copy, or of any bit of an empty slot, leaves a slot that only differs from what the block writes. The read-back then expects three copies or all zeros once the word has been written again.

The testbench keeps a list of the faults until a write of their word clears them. A cleared bad slot counts as an expected scrub and drops the damaged flow from the model. The bad-slot bit of ``STATUS`` is predicted from the faults in the words that a command reads. A fault is in doubt while a command runs, after a move chain, and once aging has been on since the last reset, because refreshes and steps can then rewrite its word at any time. For a fault in doubt the parity flag and the bad-slot bit are accepted either way, and ``SCRUBS`` and ``OCCUPANCY`` within bounds.

Tests
-----

You run a test with ``make run-<test>``, for example ``make run-flow_basic``, which builds the binary of the test's size and generates the cases if needed. ``dv/tb/flow_tests.mk`` and ``dv/tb/flow_gen_tests.mk`` list the tests, the ones run at 16 buckets, the case of each test and its plusargs. A test reads the case named like itself without the ``flow_`` prefix, unless its list names another. Unless the table says otherwise, keys are offered with stalls of 10% and results taken on 60% of cycles, and the host port has random delays. Many tests at 16 buckets run with ``+axi_fast``.

Directed tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 14 8

   * - Test
     - Buckets
     - Drives and checks
     - Specification
     - Finding
   * - ``flow_regs``
     - 1,024
     - Reset values of every register (``KICK_BOUND`` 16, ``AGE_CTRL`` 0x300, ``AGE_PERIOD`` 65,536, and zero for the others apart from ``ID``, ``VERSION`` and ``PARAMS``, ``COMMAND`` included). ``KICK_BOUND`` written 0 reads 1 and wider values are cut to 5 bits. ``AGE_CTRL`` keeps only bits 0 and 10:8 and stores limit 0 as 1. ``AGE_PERIOD`` below 16 reads 16 and all ones is kept. ``TABLE`` and staging registers read back with their unused bits clear. Writes to the read-only registers are OKAY and change nothing. 21 unmapped and unaligned addresses answer SLVERR, with zero on a read and no effect on a write. ``COMMAND`` codes 0, 8 to 15 and 0xFFFFFFF8, and ``READ`` and ``INVALIDATE`` with bucket B or 0xFFFF, answer SLVERR and leave ``STATUS``, ``RESULT_POS`` and the read-back registers as they were. A ``READ`` of the last bucket with bits 31:4 of the code set runs as ``READ``
     - Registers, Commands
     -
   * - ``flow_regs16``
     - 16
     - As ``flow_regs`` on the 16-bucket build with no host delays, so that ``PARAMS`` reads 16 and the bucket range of ``READ`` and ``INVALIDATE`` is met at B = 16
     - Registers, Commands
     -
   * - ``flow_empty``
     - 1,024
     - Read-back after the first reset. Then three rounds of 40 flows over eight tables, their lookups, and a reset of 3 to 5 cycles. After each reset the read-back must find an empty table, ``OCCUPANCY``, ``INSERTIONS`` and ``LOOKUPS`` must read zero, and all 40 keys must miss
     - Reset
     -
   * - ``flow_basic``
     - 1,024
     - Every command on both key types. An IPv4 flow is found and hit by an alias key that differs only in the ignored address bits. The same key in an IPv6 table is a flow of its own, and there the alias key misses. An IPv6 flow is inserted, found and hit, and a key one bit away misses. After a few aging sweeps at limit 7, ``SEARCH`` must show a non-zero age, and an ``INSERT`` by the alias key must update the flow in place, keep its age and replace its action, flow ID and static flag. ``READ``, ``INVALIDATE`` twice, ``DELETE`` twice and by the alias key, then 30 flows in three tables with ``FLUSH_TABLE``, ``FLUSH_ALL``, lookups and read-backs
     - Keys and tables, Lookups, Commands
     -
   * - ``flow_random``
     - 1,024
     - 2,000 random commands while keys from a pool of up to 600 are offered one a cycle. Half the commands are insertions, of new keys and of pool keys in equal parts. The rest are deletions (15%), searches (15%), ``READ`` at random positions (8%), ``INVALIDATE`` at random positions or at the last returned position (10.5%), ``FLUSH_TABLE`` (1.2%) and ``FLUSH_ALL`` (0.3%). Every 250 commands the key stalls are drawn from 0 to 40% and the result bus from random ready of 20% to 100% or, one time in four, stalls of 20 to 200 cycles. Read-back after the first three full insertions, every 1,000 commands and at the end. Fails unless some insertion, deletion and hit took place
     - Commands, Lookups, Meetings
     -
   * - ``flow_random16``
     - 16
     - As ``flow_random`` with 1,500 commands and no host delays. The table fills, and no insertion may be full below half load
     - Commands, Read-modify-writes
     -
   * - ``flow_aging``
     - 16
     - Three rounds at limits 7, 1 and 3 for 10, 3 and 5 sweeps at period 16, each on 36 flows in four tables. A third are idle, a third are looked up in turn with one key every three cycles on average, and a third are static. Deadlines are checked once a sweep. At the end all idle flows must have been reported, and no static flow, nor any hit flow at limits above 1. Fails unless an eviction was seen
     - Aging, Eviction queue
     -
   * - ``flow_evict_full``
     - 16
     - 102 insertions of idle flows (80% of the slots), aging at limit 1 and period 16, and no read of ``EVICT``. ``EVICT_LEVEL`` must then be above 8 and at most 16, and over the next 640 cycles neither it nor ``EVICTIONS`` may change, because a step waits for eight free entries. Reports are then popped with gaps of 1 to 60 cycles until all flows have been reported. ``EVICTIONS`` must equal the flows installed, and ``OCCUPANCY`` and ``EVICT_LEVEL`` must read zero
     - Eviction queue, Aging
     -
   * - ``flow_hit_before_step``
     - 16
     - One non-static flow at limit 2 and period 64. In 48 rounds the flow is brought to age 1, and a key is sent 60 to 71 cycles after the step at the index before the flow's, so that its read lands around the step at the flow's index. A lookup granted before the step's locking read must save the flow, and a later one must leave it evicted. Fails unless some lookup was granted in the cycle just before a step's read and some after it
     - Aging, Meetings
     -
   * - ``flow_f1``
     - 16
     - A forced chain of eight static flows in table 3, and 40 non-static flows off the chain in tables 0 and 1. After several aging sweeps at limit 7 the table-0 flows are looked up one a cycle with no back-pressure, so that their refreshes pile up. ``FLUSH_TABLE`` of table 1 runs under these lookups, then again with result ready 50%, then the chain insertion with eight moves under result stalls of 5 to 40 cycles. Fails if the refresh queue never held eight entries, if the insertion did not make eight moves, or if a flow hit at full rate was evicted
     - Bus rules, Aging
     - F1
   * - ``flow_f3_slices``
     - 16
     - For each of the 12 parity slices (body slices 0 to 10 and the age), a flow is placed with a neighbour in the same bucket and one bit of the slice or its parity bit is flipped. Lookups of the flow and of an absent key on its pair must miss with the parity flag and the neighbour must hit without it. ``SEARCH`` must return not found with the bad-slot bit, ``READ`` must show the slot valid and not clean, and ``OCCUPANCY`` must be unchanged. One write then clears it, in turn a ``FLUSH_TABLE`` of another table, an ``INVALIDATE`` or a ``DELETE`` of the neighbour, and an ``INSERT`` into its bucket. That command must report the bad slot, ``SCRUBS`` and ``SCRUB_POS`` must show the scrub, both lookups must then miss without the flag, and the flow must insert again
     - Slot layout, Read-modify-writes
     - F3
   * - ``flow_f3_chain``
     - 16
     - A forced chain of ten moves. Three of the four flows in the middle bucket are made bad beforehand. The fourth, the only victim the search can take there, is flipped once the search has read the bucket after it. The insertion must still make ten moves and report the bad slot, and ``SCRUBS`` must count the three bad slots and not the victim's old slot. The victim's key must then miss with the parity flag, a ``DELETE`` of it must return not found and report the bad slot, and its key must then miss without the flag. Counters, ``OCCUPANCY`` and read-back are checked in between
     - Cuckoo search and moves
     - F3
   * - ``flow_f5``
     - 16
     - 60 flows in three tables. One valid copy is flipped in a full slot and in an empty slot, all keys are looked up twice, and ``OCCUPANCY`` and the read-back must be unchanged. The flipped slots are then rewritten, after fresh flips each time, by aging sweeps (which must leave no flipped copy), by a ``FLUSH_TABLE`` of an empty table, by ``INVALIDATE`` of both slots and by ``FLUSH_ALL``. ``OCCUPANCY`` must follow the model throughout
     - Slot layout, Occupancy and counters
     - F5
   * - ``flow_init``
     - 1,024
     - Two rounds of a 4-cycle reset with no host delays and no key stalls. A key and a ``TABLE`` write are offered in the first cycle after reset, and the write must be accepted in that cycle. An ``ID`` read and a command (``INSERT``, then ``FLUSH_ALL``) follow together. The read must be answered and the ``COMMAND`` write accepted within B/2 cycles of reset, and the command must not be answered before the sweep ends, B + 1 cycles after reset. The key must be accepted exactly when the sweep ends. A third reset follows, and a key and a ``SEARCH`` first offered in the cycle the sweep ends must both be accepted in that cycle
     - Reset, Meetings
     -
   * - ``flow_reset_traffic``
     - 1,024
     - Four rounds of 50 flows looked up one a cycle with key stalls of 10% and random or long result stalls. After 100 to 400 cycles a ``LOOKUPS`` read is offered, and in the next cycle reset is asserted for 1 to 4 cycles. In the first cycle after reset a ``STATUS`` read, which must be accepted in that cycle and read zero, and a key are offered. The key must wait for the init sweep, the model must be empty, ``OCCUPANCY`` must read zero, the counters must agree and no flow may hit after the reset. The test does not require the ``LOOKUPS`` read to be still open when reset comes
     - Reset
     -
   * - ``flow_reset_command``
     - 1,024
     - Three rounds of 40 flows and a ``FLUSH_TABLE`` or ``FLUSH_ALL`` cut by a reset B/2 to 2B cycles after its ``COMMAND`` write. The write must get no response. A ``STATUS`` read and a key are offered in the first cycle after reset as in ``flow_reset_traffic``, and ``STATUS`` must read zero. A 1-cycle reset then follows, and a ``SEARCH`` written during the init sweep must not be answered before B cycles
     - Reset, Meetings
     -
   * - ``flow_key_type``
     - 1,024
     - Table 2 changes from IPv4 to IPv6 while its flow is looked up one a cycle, by its key with noise in the ignored bits and by the masked key. The masked key must then hit, a key with the upper address bits set must miss, and ``SEARCH`` must find the flow. In table 3 a wide IPv6 flow (upper address bits set) and a narrow one are installed, and the table changes to IPv4. The wide flow must miss, and ``DELETE`` and ``SEARCH`` must return not found for it, the narrow one must hit, and an ``INSERT`` of the wide key must install a new, masked flow that hits. ``INVALIDATE`` by position removes the stranded flow. Back at IPv6 the masked key must hit the new flow and the wide key miss
     - Keys and tables
     -
   * - ``flow_counters``
     - 16
     - The table is filled until eight insertions are full, then 300 lookups, a flipped key bit whose lookup must return the parity flag, 20 random keys, a deletion of every seventh flow, and aging at limit 1 for several sweeps with ``EVICT`` read. Counters are compared after each stage. Fails unless evictions, scrubs, parity results and deletions all took place
     - Occupancy and counters
     -
   * - ``flow_age_cadence``
     - 1,024
     - 40 idle flows on distinct bucket indices, aging at limit 1 and period 32, and ``EVICT`` read every 200 cycles. The flow of the next index is looked up back to back until it misses, so that the last hit and the first miss bracket the write of its step. One offset must fit every flow: the step at index i is taken at the ``AGE_CTRL`` write plus (i + 1) x 32 cycles plus the offset, and writes within eight cycles, with four cycles of slack for the lookup's wait on the engine. The offset must lie within half a period. A cadence of 33 cycles leaves no common offset after a few steps
     - Aging
     -
   * - ``flow_axi_split``
     - 16
     - Writes with the address offered 0 to 6 cycles before or after the data, and both at once, in eight rounds of fixed delays and 40 insertions with delays drawn apart. Each round writes a ``TABLE`` register and reads it back, inserts, searches and looks up a flow, writes an unlisted code, and deletes the flow in every third round. Every write must be accepted in the first cycle that holds both its address and its data, and each of the three orders must occur
     - Bus rules
     -
   * - ``flow_refresh_search``
     - 16
     - 16 rounds. Each of the four flows of bucket A goes to its own full bucket X, the flows of every X go to Z, and Z and W hold eight flows of their own pair. The new flow's way-1 bucket is full too, so the search must end full after ten victims whatever the candidate order. The flows are aged once and aging is stopped. The first search read of way 1 names the first victim, and once the search reads way 0 the first victim's slot is made bad and the other flows of A are hit back to back. The slot must stay bad until the search has read its last bucket. ``SCRUBS`` must then be unchanged and ``OCCUPANCY`` the same, or each must move by one when a refresh after the search cleared the slot, and every other slot must hold the flow it held before. A slot still bad is cleared by ``INVALIDATE``, which must report the bad slot, count one scrub and set ``SCRUB_POS``. Fails unless a refresh of A came between the flip and the end of the search in some round
     - Cuckoo search and moves
     - F6
   * - ``flow_refresh_moves``
     - 16
     - 24 rounds of a two-victim path: any flow of the new flow's way-0 bucket A, whose flows all go to the full bucket B, then the one flow of B whose other bucket Y has a free slot. That exit flow is made bad by a flipped body parity bit once the search has read Y, and the other flows of B, aged beforehand, are looked up so that their refreshes meet the moves. The lookups start at the first search read of B, at the first search read of way 0, at the flip, or at the first move. The insertion must make two moves with the new flow in A. The first victim must hold the exit flow's old slot with age 0, and the exit flow must be in the free slot of Y with all three valid copies, age 0, its fields and its body parity with the flipped bit. Every other slot must hold the flow it held before, ``SCRUBS`` must be unchanged and ``OCCUPANCY`` one higher. The exit flow's key must then miss with the parity flag, and its ``DELETE`` must return not found with the bad-slot bit, one scrub at its slot in ``SCRUB_POS`` and ``OCCUPANCY`` one lower, after which the key misses without the flag. Fails unless, in some round, a refresh of B came after the flip and before the second move, which overwrites the exit flow's old slot
     - Cuckoo search and moves
     - F7
   * - ``flow_refresh_hole``
     - 16
     - 24 rounds of a path that comes back to a bucket X of way 1. The new flow's way-0 bucket A and three buckets A1 to A3 hold flows whose way-1 bucket is X, and X holds one flow of each Ak and, at slot 3 in even rounds and slot 0 in odd ones, a flow of another way-0 bucket T, made bad before the command. So the search alternates between X and the Ak until X has no candidate left, and ends full unless X gains a free slot. The first search read of way 0 names the second victim, the flow of X whose Ak is read, and that victim is made bad by a flipped body parity bit. Round r takes timing r mod 3. At timing 0 the other flows of X, aged beforehand, are hit from the naming and the flip comes at the next search read of way 1, when the step at X has taken the victim. At timing 1 the flip comes there too and the hits start with it. At timing 2 the flip and the hits come at the naming, while the victim is still a candidate. The refreshes that the hits post clear the bad flow of T while the search runs. When the insertion completes, it must make an odd number of moves, at least three, with the new flow in A. The first victim must hold the second victim's old slot with age 0, the second victim must be the only bad slot of its Ak with its fields and flipped body parity, and the last victim must be clean with age 0 in the cleared slot. ``SCRUBS`` must rise by exactly one and ``OCCUPANCY`` must be unchanged. At timing 2 a refresh of X between the flip and the step's end, the search's read of the victim's Ak that follows the three reads of the candidates' buckets, may instead clear the victim before its step takes it. The slot of Ak that its move writes must then be all zeros, ``SCRUBS`` must rise by two and ``OCCUPANCY`` fall by one. The read-back must find every flow once, the bad copy must then be scrubbed by the ``DELETE`` of its key, and a ``DELETE`` of the first and of the last victim must leave their keys missing. When the insertion is full, every slot must be unchanged apart from the two bad slots, which only a refresh may clear, the second victim's not between its step and the last search read. Fails unless, in some round at timing 0 or 1, the insertion completed through the cleared slot after a refresh of X came between the flip and the first move
     - Cuckoo search and moves, Read-modify-writes
     - F6, F7, F9
   * - ``tb_kac_flow_upd``
     - 16
     - The update engine alone against a model of the memory, the arbiter and the age unit (see Update engine testbench). Placement, nine flows on one pair at three kick bounds, parity faults against eight kinds of write, flipped valid copies, forced chains of 1 to 7 victims, aging, refreshes during flushes and moves, resets in mid-command, and 5,500 random commands
     - Commands, Aging, Reset
     - F1, F2, F3, F5

Tests on generated sets
~~~~~~~~~~~~~~~~~~~~~~~

These tests run the script of their case through the command tasks, so the model checks each command as in the directed tests. Each script line adds its own checks of the outcome, the moves and the position that it gives. The bucket words that the engine reads during each ``INSERT`` are counted while aging has never been on, so that no refresh reads. An update and an insertion without moves must read exactly the two words of the key's buckets. Of an insertion with n moves, the first read takes two words, each move two and the last write one or two, and the rest, the search, must lie between n and 5 x n - 1 words. A full insertion's search must read at most 5 x ``KICK_BOUND`` - 1 words, and at least the kick bound or eight where the line expects full, so that the count cannot pass by seeing no reads. Keys from ``keys.txt`` are sent in file order, and each result is compared with the file as well as with the model, with the parity flag clear. A script with chains reads back the whole table at each chain after the first, and each script test reads it back at the end.

.. list-table::
   :header-rows: 1
   :widths: 18 8 52 14 8

   * - Test
     - Buckets
     - Drives and checks
     - Specification
     - Finding
   * - ``flow_hash``
     - 1,024
     - Case ``hash_1024``. Every vector is sent as a key, with no key stalls, after a ``TABLE`` write where its key type differs. The bucket pair and table ID on the front end's read request must equal the vector, compared in the low log2 B bits of each bucket field. The results are checked as misses
     - Hash, Keys and tables
     -
   * - ``flow_hash_16``
     - 16
     - As ``flow_hash`` on case ``hash_16``
     - Hash, Keys and tables
     -
   * - ``flow_placement``
     - 16
     - Case ``placement``, with key stalls of 20% and result ready 50%. Outcomes and positions as predicted, the bucket counts, and every key against ``keys.txt``
     - Read-modify-writes
     -
   * - ``flow_chains``
     - 16
     - Case ``chains``. Each chain insertion must be inserted with its length in moves at way 0 of the first path bucket, and the bucket counts along the path must match
     - Cuckoo search and moves
     -
   * - ``flow_kick_bound``
     - 16
     - Case ``kick_bound``. Each insertion must be full within the time and word limits, leave all slots as they were (by ``READ``), and a ``SEARCH`` of the flow must return not found
     - Cuckoo search and moves
     - F8
   * - ``flow_lookahead``
     - 16
     - Case ``lookahead``. Each insertion must make exactly the moves of its round, with the new flow in its predicted slot after one move, and the flow with room must be found in the slot that was freed for it
     - Cuckoo search and moves
     -
   * - ``flow_refresh_path``
     - 16
     - Case ``refresh_path``. The bad flow of B is flipped just before the command, so that B holds a bad slot off the path. The exit flow is made bad by a flipped body parity bit once the search has read Y. One flow of B is hit from the first search read of way 0 (timing 0), from the flip (1) or from the first move (2), and the other from the flip, or from the first move at timing 2. The checks are those of ``flow_refresh_moves``, except that the slot of the bad flow must be all zeros, ``SCRUBS`` must rise by exactly one with that slot in ``SCRUB_POS``, and ``OCCUPANCY`` must be unchanged. The bad flow's key must then miss without the parity flag. Fails unless a refresh of B came while the exit flow's slot was bad on the path in some round
     - Cuckoo search and moves, Read-modify-writes
     - F7
   * - ``flow_nine_keys``
     - 16
     - Case ``nine_keys_16``. The ninth insertion must be full at bounds 16 and 31, within the time and word limits, with all slots unchanged, and both buckets must still hold four flows
     - Cuckoo search and moves
     - F2, F8
   * - ``flow_nine_keys_1024``
     - 1,024
     - As ``flow_nine_keys`` on case ``nine_keys_1024``, with the snapshot read from the RAM arrays
     - Cuckoo search and moves
     - F2, F8
   * - ``flow_chain_lookups``
     - 1,024
     - Case ``chain_lookups``, results always taken. During each chain insertion the watched keys are sent one a cycle. Each watched lookup from before to after the insertion must hit, and the keys accepted while the ``COMMAND`` write is open must number at least a fifth of its cycles
     - Cuckoo search and moves, Meetings
     -
   * - ``flow_realistic``
     - 1,024
     - Case ``realistic``, with key stalls of 20% and result ready 50%. The load, then the 6,000 keys against ``keys.txt``, then the 900 commands while 24,000 keys drawn at random from the case are looked up. Read-back at the end
     - Commands, Lookups
     -

Target tests
~~~~~~~~~~~~

The target tests run at 1,024 buckets with no host delays. Throughput is the number of cycles from the first key accepted to the last result, divided by the number of results. Latency runs from the cycle in which a key is accepted to the first cycle in which its result is valid.

.. list-table::
   :header-rows: 1
   :widths: 24 14 42 20

   * - Test
     - Case
     - Drives
     - Target
   * - ``flow_throughput``
     - ``load90``
     - Load to 7,373 flows (90%), then the 20,000 keys offered one a cycle with no stalls and no back-pressure, each checked against ``keys.txt``. Read-back at the end
     - At most 1.05 cycles per lookup
   * - ``flow_throughput_updates``
     - ``load90``
     - As ``flow_throughput``, with aging on at limit 7 and period 16, while the host runs the 1,500 measured pairs back to back. The lookups are checked against the model only. The script must not run out before the last result, the first ``COMMAND`` write must come within 100 cycles of the first key, and no stretch of more than 100 cycles without an open command may occur while the lookups run
     - At most 8.6 cycles per lookup
   * - ``flow_latency``
     - ``realistic``
     - Load to ``mark traffic``, then the first 400 keys one at a time on an idle engine, each after the previous result and four idle cycles
     - At most 12 cycles, worst case over the keys
   * - ``flow_insert_time``
     - ``load90``
     - Load to 90%, then the 1,500 measured pairs while keys of the case arrive at a mean of one per 8.6 cycles. Each insertion is timed from the acceptance of its ``COMMAND`` write to its response, whether inserted or full. Read-back at the end
     - Mean at most 64 cycles
   * - ``flow_capacity_0`` to ``flow_capacity_3``
     - ``capacity_0`` to ``capacity_3``
     - Insertions into an empty table until the first full outcome, which must come before the 8,704 flows run out. The share is the flows held then over the 8,192 slots. Read-back at the end
     - First failed insertion at 90% or more, for each of the four sets

A target test prints one line per figure, in the form ``FIGURE flow_latency <value> (target <= 12.00)``, with ``MISSED`` appended when the target is not met. It then finishes its other checks and fails with the reason ``missed target``. The figures themselves are not part of this plan.

Update engine testbench
-----------------------

``tb_kac_flow_upd`` drives ``kac_flow_upd`` at 16 buckets per way. Its memory holds two ways with the read data held on the outputs until the next read, and starts with random contents, so the init sweep must clear it. It also forms the slot status that the match unit gives for engine reads. An arbiter keeps lookups out for three cycles after a locking read and otherwise alternates between random lookups and the engine. A model of ``kac_flow_age`` posts refreshes, raises aging steps with their own period and limit, and returns the age decisions of the specification: a bad slot cleared as a scrub, a static slot kept, a slot with a queued or posted refresh set to age 0, and any other valid slot aged by one or evicted at the limit.

The testbench runs these phases in order:

* an ``INSERT`` presented during reset, which must run after the sweep into slot 0 of its way-0 bucket,
* placement on one bucket pair (the emptier bucket, way 0 on a tie, the lowest free slot, and an update in place that keeps the age),
* nine flows on one pair, where the ninth must be full after min(bound, 8) kicks at bounds 16, 8 and 3, and leave the pair unchanged,
* ``SEARCH``, ``READ`` and ``INVALIDATE`` on valid, empty and missing slots,
* a flipped bit in each of the 12 parity slices, met in turn by ``FLUSH_TABLE``, ``INVALIDATE``, ``DELETE``, an ``INSERT`` into its bucket, an aging step, a refresh, ``SEARCH`` then ``INVALIDATE``, and ``READ`` then ``INSERT``, after which no bad slot may remain,
* one flipped valid copy in 24 rounds, rewritten by a step, a flush or an invalidation,
* forced chains of 1 to 7 victims preloaded into the memory, some with bad filler slots so that each victim is known, at kick bounds from 2 to 31 with two of them full at the bound, one with a victim made bad during the moves, and three with refreshes posted on the path,
* aging at limit 2 with lookups, refreshes and a flush in the middle,
* six flushes with refreshes posted on 60% of cycles,
* six resets 1 to 40 cycles into a flush, with an ``INSERT`` held through the reset that must leave exactly one flow,
* 2,500 random commands with aging, then 3,000 near a full table with bits flipped on 3% of commands, with the kick bound, lookup rate, refresh rate and aging settings drawn anew every 200 commands.

It checks each engine access against its own model of the read-modify-write that the access belongs to. Keyed commands must read both ways at the key's pair, ``READ`` and ``INVALIDATE`` the bucket of their position, and a flush each index in turn. Each kick must read the other bucket of a victim that the rules allow, on one of the candidate paths that the testbench follows, because the LFSR cannot be seen. Every write must come three cycles after its locking read, in its ways and buckets, and equal the word the model forms for the insertion, update, deletion, invalidation, flush, refresh, aging step or move. A search may end full only at the kick bound or at a bucket with no eligible victim. In addition:

* no write falls outside a read-modify-write, and no read falls in the init sweep, which must clear every word within B + 8 cycles,
* every installed flow is in one of its two buckets in each cycle in which the memory changed,
* at quiet points every clean slot is one installed flow with its fields, and ``occupancy_o``, the scrub and eviction counts and the scrub positions match the model,
* the outcome, bad-slot bit, moves, position and returned slot of each command match, and the command counts agree one cycle after it is done,
* a command ends within 64 cycles plus 16 for each access it may make, a waiting lookup is granted within four cycles, a popped refresh is the next read-modify-write, a refresh waits at most 800 cycles, and an idle engine takes a due step within 24 cycles.

The testbench also keeps its own list of cases, and it fails when one of them was never seen: ``insert_way0``, ``insert_way1``, ``insert_updated``, ``update_keeps_age``, ``insert_into_bad_slot``, ``chain_short``, ``chain_3_or_more``, ``full_at_bound``, ``full_exhausted``, ``bad_victim_moved``, ``victim_flipped_before_move``, ``refresh_in_move_chain``, ``refresh_in_command``, ``refresh_in_flush``, ``eviction``, ``step_hit``, ``step_waits_for_command``, ``lookup_waits_for_engine``, ``engine_waits_for_lookup``, ``reset_mid_command`` and ``command_at_reset_release``. Its hash model is checked against three values from ``zlib.crc32`` before it starts.

Cover points
------------

Each point below is one concurrent cover written with ``KAC_COVER``. A point on the state of one unit sits in that unit. The points that span units sit in ``kac_flow_cover`` (``dv/coverage/kac_flow_cover.sv``), which is bound into ``kac_flow_top`` and reads only the top's ports and the struct signals between its units. The top-level testbench has no covers of its own.

``make coverage`` runs ``tb_kac_flow_upd`` and the flow tests listed in ``FLOW_COV_TESTS`` in ``dv/tb/flow_cover_tests.mk``, each with its coverage written to its own file. The list holds the tests that hit a point or a line that the others miss. ``flow_lookahead``, ``flow_refresh_path`` and ``flow_f3_chain`` are added so that the path rules of the update engine are reached at the top level as well as in its own testbench. The other tests, among them the random, throughput, latency and capacity tests, add nothing to the figures and run in ``make test`` only. The flow coverage builds add ``kac_flow_cover`` through ``dv/coverage/kac_flow_cover.f`` and compile without optimization. ``make coverage`` merges them with the runs of the other blocks and prints, in its flow table section, the lines and branches of each flow unit and of each shared module that the flow builds compile, and the points of each unit. It fails when a unit is below 90% of its lines or branches, when a point listed below is not compiled or never hit, when a cover of the flow table is missing from these tables, when a row of these tables or a line of the coverage data cannot be read, when a point in the table titled "Not hit" has no reason, or when a run fails in a way that ``dv/known_issues.txt`` does not excuse. ``kac_flow_top`` holds only instances and continuous assignments, so it has no line or branch points. Code that no input can reach, and checking code whose failing branch runs only when its assertion fails, is excluded in ``dv/coverage/exclusions.vlt``, each line with its reason. These exclusions name line numbers, so each reason names a signal, function or constant of its lines, and the report fails when the lines no longer hold any of them. Check the exclusions again whenever a flow unit changes. A point that no test reaches is listed in the table titled "Not hit" with its reason.

The flow builds count each instance apart, so each pass of a generate loop is a point of its own, named with its scope and index (``g_slice[3].cover_parity``). A name with a range in braces stands for one point per value. The column "Hit by" names up to three runs that hit the point, and for a range the runs that hit every value of it. Note that a test that fails stops at ``$fatal`` and writes no coverage.

.. list-table:: Flow table cover points
   :header-rows: 1
   :widths: 16 24 40 20

   * - Unit
     - Cover
     - Shows
     - Hit by
   * - ``kac_flow_front``
     - ``front_full_rate``
     - Keys are accepted in four cycles in a row
     - ``flow_basic``, ``flow_reset_traffic``, ``flow_nine_keys_1024`` and 8 more
   * - ``kac_flow_front``
     - ``front_full_stall``
     - Stages A and R both hold a lookup, the read is not granted, and another key is offered
     - ``flow_basic``, ``flow_reset_traffic``, ``flow_hash_16`` and 7 more
   * - ``kac_flow_front``
     - ``front_room_wait``
     - A lookup waits in stage R because the match unit reports no room
     - ``flow_basic``, ``flow_reset_traffic``, ``flow_nine_keys_1024`` and 5 more
   * - ``kac_flow_mem``
     - ``mem_lookup_waits_lock``
     - A lookup is granted after waiting the full four cycles
     - ``flow_f1``, ``flow_refresh_path``, ``flow_chain_lookups`` and 2 more
   * - ``kac_flow_mem``
     - ``mem_lookup_wins_tie``
     - A lookup is granted while the update engine also requests
     - ``flow_f1``, ``flow_refresh_path``, ``flow_chain_lookups`` and 2 more
   * - ``kac_flow_mem``
     - ``mem_upd_wins_tie``
     - The update engine is granted outside a lock while a lookup waits
     - ``flow_f1``, ``flow_refresh_path``, ``flow_chain_lookups`` and 2 more
   * - ``kac_flow_mem``
     - ``mem_one_way_write``
     - The update engine writes one way only
     - ``flow_key_type``, ``flow_basic``, ``flow_f1`` and 10 more
   * - ``kac_flow_match``
     - ``match_queue_full``
     - The result queue holds eight results
     - ``flow_reset_traffic``, ``flow_hash_16``, ``flow_f1`` and 2 more
   * - ``kac_flow_match``
     - ``match_full_rate``
     - A result is pushed and one popped in the cycle a lookup is granted
     - ``flow_basic``, ``flow_reset_traffic``, ``flow_nine_keys_1024`` and 8 more
   * - ``kac_flow_match``
     - ``match_refresh_post``
     - A lookup posts a refresh
     - ``flow_f1``, ``flow_refresh_path``, ``flow_throughput_updates`` and 1 more
   * - ``kac_flow_match``
     - ``match_parity_error``
     - A result is formed with the parity flag
     - ``flow_f3_slices``, ``flow_f3_chain``, ``flow_counters`` and 1 more
   * - ``kac_flow_match``
     - ``match_hit_way1``
     - A lookup hits in way 1
     - ``flow_reset_traffic``, ``flow_nine_keys_1024``, ``flow_f1`` and 6 more
   * - ``kac_flow_match``
     - ``match_update_read``
     - The data cycle carries a read of the update engine
     - most tests
   * - ``kac_flow_upd``
     - ``upd_refresh_in_search``
     - A refresh is popped during a cuckoo search
     - ``flow_f1``, ``flow_refresh_path``, ``flow_throughput_updates`` and 1 more
   * - ``kac_flow_upd``
     - ``upd_refresh_in_chain``
     - A refresh is popped during the moves of a chain
     - ``flow_refresh_path``, ``flow_throughput_updates``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_refresh_holds_bad_victim``
     - A refresh writes the bucket of a victim whose slot has turned bad since the search, and leaves that slot as read
     - ``flow_refresh_path``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_full_at_bound``
     - A search ends full with as many victims as the kick bound
     - ``flow_counters``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_full_no_victim``
     - A search ends full below the kick bound, at a bucket with no victim left
     - ``flow_nine_keys_1024``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_chain_at_bound``
     - A path completes with as many victims as the kick bound
     - ``flow_chains``, ``flow_lookahead``, ``flow_chain_lookups`` and 1 more
   * - ``kac_flow_upd``
     - ``upd_lookahead_direct``
     - A lookahead read is issued straight from cycle M of the one before, its candidate hashed in the data cycle, because no refresh waits
     - ``flow_nine_keys_1024``, ``flow_f1``, ``flow_f3_chain`` and 7 more
   * - ``kac_flow_upd``
     - ``upd_path_by_second``
     - A path completes at the second candidate of its last step
     - ``flow_counters``, ``flow_lookahead``, ``flow_refresh_path`` and 2 more
   * - ``kac_flow_upd``
     - ``upd_path_by_third``
     - A path completes at the third candidate of its last step
     - ``flow_lookahead``, ``flow_refresh_path``, ``flow_throughput_updates`` and 1 more
   * - ``kac_flow_upd``
     - ``upd_path_by_fourth``
     - A path completes at the fourth candidate of its last step
     - ``flow_counters``, ``flow_lookahead``, ``flow_throughput_updates`` and 1 more
   * - ``kac_flow_upd``
     - ``upd_insert_over_bad``
     - An ``INSERT`` places its flow in its first read-modify-write while that write scrubs a bad slot
     - ``flow_f3_slices``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_move_gone_victim``
     - A move finds the majority valid of its victim's slot clear
     - ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_move_bad_victim``
     - A move copies a victim whose slot has turned bad since the search
     - ``flow_f3_chain``, ``flow_refresh_path``, ``tb_kac_flow_upd``
   * - ``kac_flow_upd``
     - ``upd_step_evicts``
     - An aging step evicts at least one flow
     - ``flow_counters``, ``flow_cover_evict_full``, ``flow_cover_step_hit`` and 1 more
   * - ``kac_flow_upd``
     - ``upd_step_waits``
     - An aging step is requested while a command runs
     - ``flow_f1``, ``flow_throughput_updates``, ``tb_kac_flow_upd``
   * - ``kac_flow_age``
     - ``refresh_full``
     - The refresh queue holds eight refreshes
     - ``flow_f1``
   * - ``kac_flow_age``
     - ``refresh_push_pop``
     - A refresh is posted in the cycle the engine pops one
     - ``flow_f1``, ``flow_refresh_path``, ``flow_throughput_updates`` and 1 more
   * - ``kac_flow_age``
     - ``step_hit_queued``
     - A step counts a slot as hit from a refresh already in the queue
     - ``flow_throughput_updates``
   * - ``kac_flow_age``
     - ``step_evicts_eight``
     - One step evicts all eight slots of its pair
     - ``flow_counters``, ``flow_cover_evict_full``
   * - ``kac_flow_age``
     - ``step_waits_for_room``
     - A step is due while the eviction queue has fewer than eight free entries
     - ``flow_counters``, ``flow_cover_evict_full``
   * - ``kac_flow_age``
     - ``step_index_wrap``
     - A step is taken at the last bucket index, so the scan wraps
     - ``flow_basic``, ``flow_f1``, ``flow_f5`` and 4 more
   * - ``kac_flow_age``
     - ``step_on_time``
     - A step is taken exactly ``AGE_PERIOD`` cycles after the one before
     - ``flow_basic``, ``flow_f1``, ``flow_f5`` and 5 more
   * - ``kac_flow_age``
     - ``evict_full``
     - The eviction queue holds 16 reports
     - ``flow_cover_evict_full``
   * - ``kac_flow_age``
     - ``evict_push_pop``
     - A step pushes reports in the cycle a read of ``EVICT`` pops one
     - ``flow_counters``
   * - ``kac_flow_reg``
     - ``cmd_unknown_code``
     - A ``COMMAND`` write with a code that is not listed
     - ``flow_regs``
   * - ``kac_flow_reg``
     - ``cmd_position_range``
     - A ``READ`` or ``INVALIDATE`` with a bucket of B or more
     - ``flow_regs``
   * - ``kac_flow_reg``
     - ``cmd_held_in_init``
     - A command waits for the init sweep to end
     - ``flow_init``
   * - ``kac_flow_reg``
     - ``cmd_read_while_busy``
     - A register read is accepted while a command runs
     - ``flow_f1``
   * - ``kac_flow_reg``
     - ``cmd_bad_slot``
     - A command completes with the bad-slot bit
     - ``flow_f3_slices``, ``flow_f3_chain``, ``flow_refresh_path``
   * - ``kac_flow_reg``
     - ``evict_read_empty``
     - ``EVICT`` is read while the queue is empty
     - most tests
   * - ``kac_flow_reg``
     - ``evict_read_pop``
     - A read of ``EVICT`` pops a report
     - ``flow_counters``, ``flow_cover_evict_full``, ``flow_cover_step_hit``
   * - ``kac_flow_reg``
     - ``evict_read_with_push``
     - A read of ``EVICT`` pops a report in the cycle a step pushes
     - ``flow_counters``
   * - ``kac_flow_reg``
     - ``host_read_write_together``
     - A read and a write are accepted in the same cycle
     - ``flow_init``
   * - ``kac_axil_slave``
     - ``axi_read_write_together``
     - A read and a write are accepted in the same cycle
     - ``flow_init``
   * - ``kac_axil_slave``
     - ``axi_write_held``
     - A write is offered while the write before it waits for its command to complete
     - ``flow_cover_write_held``
   * - ``kac_flow_cover``
     - ``cover_insert_inserted``
     - ``INSERT`` completes with outcome inserted
     - most tests
   * - ``kac_flow_cover``
     - ``cover_insert_updated``
     - ``INSERT`` completes with outcome updated
     - ``flow_basic``
   * - ``kac_flow_cover``
     - ``cover_insert_full``
     - ``INSERT`` completes with outcome full
     - ``flow_nine_keys_1024``, ``flow_counters``
   * - ``kac_flow_cover``
     - ``cover_delete_deleted``
     - ``DELETE`` completes with outcome deleted
     - ``flow_regs``, ``flow_basic``, ``flow_f1`` and 8 more
   * - ``kac_flow_cover``
     - ``cover_delete_not_found``
     - ``DELETE`` completes with outcome not found
     - ``flow_key_type``, ``flow_basic``, ``flow_f3_chain`` and 1 more
   * - ``kac_flow_cover``
     - ``cover_search_found``
     - ``SEARCH`` completes with outcome found
     - ``flow_regs``, ``flow_key_type``, ``flow_basic`` and 5 more
   * - ``kac_flow_cover``
     - ``cover_search_not_found``
     - ``SEARCH`` completes with outcome not found
     - ``flow_init``, ``flow_key_type``, ``flow_basic`` and 3 more
   * - ``kac_flow_cover``
     - ``cover_read_done``
     - ``READ`` completes
     - ``flow_regs``, ``flow_key_type``, ``flow_basic`` and 12 more
   * - ``kac_flow_cover``
     - ``cover_invalidate_done``
     - ``INVALIDATE`` completes
     - ``flow_key_type``, ``flow_basic``, ``flow_f3_slices`` and 1 more
   * - ``kac_flow_cover``
     - ``cover_flush_table_done``
     - ``FLUSH_TABLE`` completes
     - ``flow_basic``, ``flow_f1``, ``flow_f3_slices`` and 1 more
   * - ``kac_flow_cover``
     - ``cover_flush_all_done``
     - ``FLUSH_ALL`` completes
     - ``flow_init``, ``flow_basic``, ``flow_f5`` and 3 more
   * - ``kac_flow_cover``
     - ``g_moves[{0..16}].cover_chain``
     - An ``INSERT`` is inserted after moving 0 to 16 flows, one point per count, up to the default kick bound
     - every value: ``flow_chains``
   * - ``kac_flow_cover``
     - ``cover_chain_max``
     - An ``INSERT`` is inserted after moving 31 flows
     - ``flow_chain_lookups``
   * - ``kac_flow_cover``
     - ``cover_evict_full_step_waits``
     - The eviction queue holds 16 reports while aging is on and ``AGE_PERIOD`` cycles have passed since the last step
     - ``flow_cover_evict_full``
   * - ``kac_flow_cover``
     - ``cover_step_evicts_scrubs``
     - One aging step evicts a flow and scrubs a bad slot
     - ``flow_counters``
   * - ``kac_flow_cover``
     - ``cover_rmw_lookup_before``
     - A lookup of a bucket pair is granted in the cycle before the locking read of a read-modify-write of that pair
     - ``flow_init``, ``flow_f1``, ``flow_refresh_path`` and 3 more
   * - ``kac_flow_cover``
     - ``g_rmw[{0..4}].cover_rmw_lookup``
     - A lookup of the bucket pair of a read-modify-write is offered in the cycle of its locking read (0), in each later cycle of the lock up to the write (1 to 3), and is granted in the cycle after the write (4)
     - every value: ``flow_f1``, ``flow_refresh_path``, ``flow_chain_lookups`` and 2 more
   * - ``kac_flow_cover``
     - ``g_slice[{0..11}].cover_parity``
     - A read puts a valid slot on the RAM outputs whose parity is wrong in body slice 0 to 10 or in the age slice (11), one point per slice
     - every value: ``flow_f3_slices``
   * - ``kac_flow_cover``
     - ``cover_valid_corrected_set``
     - A read puts a valid slot on the RAM outputs with one of its three valid copies clear
     - ``flow_f5``
   * - ``kac_flow_cover``
     - ``cover_valid_corrected_clear``
     - A read puts an empty slot on the RAM outputs with one of its three valid copies set
     - ``flow_f5``
   * - ``kac_flow_cover``
     - ``cover_init_key_and_command``
     - A key and a command both wait during the init sweep
     - ``flow_init``
   * - ``kac_flow_cover``
     - ``cover_reset_in_flight``
     - Reset is asserted while a lookup is between its read request and its result
     - ``flow_reset_traffic``

.. list-table:: Not hit
   :header-rows: 1
   :widths: 16 24 30 30

   * - Unit
     - Cover
     - Shows
     - Reason
   * - ``kac_flow_age``
     - ``step_hit_posted``
     - A refresh for the step's bucket index is posted in the cycle the step's decisions are made
     - A lookup posts its refresh as many cycles after its read as a step takes from its read to its decisions, and the two reads are never granted in the same cycle. So a refresh is never posted in the cycle of the decisions. A hit read just before the step is counted from the refresh queue instead (``step_hit_queued``)
   * - ``kac_flow_reg``
     - ``counter_wrap``
     - ``LOOKUPS`` wraps from all ones as a result leaves
     - It takes 2^32 results, about 13 seconds of traffic at 320 MHz and far more than any simulation run. The counter can only be reached through the result bus, and the testbench does not write state inside the block other than the RAM arrays

Coverage tests
~~~~~~~~~~~~~~

Three tests in ``dv/tb/kac_flow_cover_tests.svh`` drive cases that the other tests reach only by chance. They run in ``make test`` like every other flow test.

.. list-table::
   :header-rows: 1
   :widths: 20 8 56 16

   * - Test
     - Buckets
     - Drives and checks
     - Specification
   * - ``flow_cover_write_held``
     - 1,024
     - A ``STAGE_FLOW`` write is offered in the cycle after a ``SEARCH`` written to ``COMMAND`` is accepted. Both writes must answer OKAY, the staging write must not be accepted before the response of ``COMMAND``, ``STAGE_FLOW`` must read the new value, and ``STATUS`` and ``RESULT_POS`` must show the ``SEARCH`` as found
     - Bus rules, Commands
   * - ``flow_cover_evict_full``
     - 16
     - Both buckets at scan indexes 0 and 1 are filled with 16 non-static flows, and aging runs at limit 1 and period 16 while nobody reads ``EVICT``. ``EVICT_LEVEL`` must reach 16 and ``OCCUPANCY`` zero, and for two more sweeps ``EVICT_LEVEL`` and ``EVICTIONS`` must not change. Then every report is taken and matched with the model
     - Aging, Eviction queue
   * - ``flow_cover_step_hit``
     - 16
     - One hot flow and three cold flows lie on one step index. The hot flow is looked up back to back with no stalls while steps run at limit 2 and period 16 for 16 sweeps. The run must see at least six steps at the index, a hit granted in the cycle before the read of one of them and a hit granted in the cycle after the write of one of them. The hot flow must never be reported and must still hit, and the three cold flows must be reported
     - Aging, Meetings

Formal proofs
-------------

``make formal`` runs SymbiYosys on the memory unit, the match unit and the update engine of the flow table at reduced sizes, next to the classifier's proofs. Each harness in ``dv/formal`` drives its unit at the unit's ports, and the target fails unless every task of every proof passes. To run one proof, name its result file, for example ``make build/formal/kac_flow_upd.result``, and read its log in ``build/formal/kac_flow_upd.log``.

.. list-table::
   :header-rows: 1
   :widths: 16 26 30 28

   * - Unit
     - Size
     - Proof
     - Other tasks
   * - ``kac_flow_mem``
     - 2 buckets per way
     - ``prove``: unbounded, by abc pdr
     - ``cover``: 16 cycles
   * - ``kac_flow_match``
     - Queues of 8 results and 8 refreshes
     - ``prove``: k-induction at 8 global clock steps (4 cycles)
     - ``cover``: 48 steps
   * - ``kac_flow_upd``
     - 4 buckets per way, kick bound 1 (``chain2`` and ``cover2`` at kick bound 2)
     - ``bound``: k-induction at 76 cycles. ``chain`` and ``chain2``: k-induction at 2 cycles
     - ``cover``: 30 cycles. ``cover2``: 48 cycles

The memory unit proof shows, with the update engine following each locking read by its write three cycles later and the front end holding a lookup request until it is granted, that:

* no lookup is granted from a locking read up to its write,
* a lookup that waits is granted within four cycles, and an engine request within one,
* a cycle grants at most one requester, only one that requests, and one whenever either requests outside a lock,
* the data cycle names the owner of the read, the lookup's tag, table and key and the bucket pair, and each way returns the word last written at the bucket it was asked for.

The match unit proof runs from a global clock because the result queue is clock-gated. The memory grants a lookup only with room and marks its data cycle in the next cycle. Slot words, settings, the engine key and the result bus ready are free, and the refresh queue is a counter that the engine pops at will. The proof follows one grant of the solver's choice through the unit and shows that:

* every grant gives exactly one result, in grant order,
* every result is in the queue three cycles after its grant, so neither stage after the read waits,
* room is given exactly while both queues can take every lookup in flight and one more,
* a refresh is posted only into a free entry, from the select stage of a lookup, for a bucket of that lookup,
* a stalled result stays on the bus unchanged.

Both proofs also read the units' own formal blocks, so the assertions written in the RTL are proved under the same contracts. At 2 buckets per way each way RAM has a single row, so the row select that ``kac_flow_ram`` uses above 256 buckets is covered by simulation only.

The update engine proof models the flow memory and the match unit's slot status. Reads are granted at once inside a lock and otherwise after at most one lookup turn, and a lookup reads both ways in every turn that the engine does not take, which changes the RAM outputs. Host commands come one at a time with keys drawn from 32 keys of table 0 that differ only in the protocol field, and the refresh queue head names any slot. The engine's clock gates are modelled as clock enables of the flip-flops behind them, so that the proof runs on one clock. Aging steps are left out, because the engine takes none while a command runs. Unlike the two proofs above, this one does not define ``FORMAL``, so the assertions of the engine's own formal block are not proved and run only as the engine's concurrent assertions in simulation.

* Task ``bound`` shows that every command ends within max(10 B + 1, 60 K + 12) cycles of its take, 72 cycles here, and that the engine follows every locking read by its write three cycles later within the read's ways and buckets. The RAM outputs, the slot status and the engine's CRC output are free in every cycle, which only adds behaviours. The induction closes at 76 cycles, longer than the longest command, so that a counterexample takes its command inside the window. It needs the harness tied to the engine's command state (a command taken, the kick bound latched, the path length within it, the flush index within the memory, a pending hash only in a write cycle), and these ties are proved with the rest. The longest command at this size, an ``INSERT`` whose search tries all four candidates with a refresh before every access and a lookup turn before every read, takes 72 cycles.
* Task ``chain`` loads the memory, when the init sweep ends, with a table that earlier commands could have left: every key at most once, each in one of its own buckets, and some slots bad. It runs ``INSERT`` commands among refreshes and lookups, and shows in every cycle that key 0, when installed at the take of a command, is in one of its buckets, that its own ``INSERT`` leaves it there, that no command ends with two clean copies of it, and that every slot written is empty or a whole flow of the set with the parity it was read with. The loaded table and the command keys are free, so key 0 takes every part: a victim, the owner of the free slot or a bystander in a bucket that the chain passes. The proof is unbounded, for any number of commands of any length, and the induction closes at 2 cycles. It needs invariants that tie the memory model to the engine: every flow in its own bucket, key 0 clean and held once (twice only while it is the copied victim, up to the next write of the chain), the command key absent during the search, the bucket buffer equal to the searched bucket, the bucket pairs of the lookahead and of each victim, an open slot and later the copy in the destination bucket, the lock, the slot status and each access as the engine issued it. They are proved with the rest and restrict nothing. The command bound is left to task ``bound``, whose free RAM data covers the modelled memory. Registers without reset start at zero in this task, which the tests on random initial state cover instead.
* Task ``chain2`` is the same proof at kick bound 2, where the search reads the first victim's other bucket again and the path holds two victims. Task ``cover2`` reaches a chain of two victims at that bound, in cycle 46 at the earliest, with lookups and refreshes left out to keep the run short.

The same properties run as concurrent assertions in every simulation of ``kac_flow_tb``, which binds the checkers ``kac_flow_mem_check``, ``kac_flow_match_check`` and ``kac_flow_upd_check`` of ``dv/formal`` into the three units. The memory checker compares each read with the RAM array, because fault injection changes stored words behind the ports. The update engine checker keeps a shadow of the memory from the reads and writes that it sees, and fails a locked write that removes a clean flow from a word when the flow is neither in the new word nor in its other bucket, during every command that keeps the flow. The gate-level build leaves the checkers out, and a build with the RAM macros leaves out the memory checker, which needs the RAM arrays.

Mutants
-------

The mutant table holds 31 rows on the flow units, M63 to M101. Eight rows drawn first (M68, M83, M84, M86, M87, M89, M90 and M91) lost their code to later rewrites of the front end and the update engine's search, were dropped, and M93 to M101 were drawn on the same files in their place. Each row names the test that must catch it, and every row runs in ``make mutants``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Rows
     - Test
   * - ``kac_flow_upd``
     - M80 to M82, M85, M88, M92 to M100
     - ``tb_kac_flow_upd``
   * - ``kac_flow_reg``
     - M72 to M79
     - ``flow_regs``, and ``flow_evict_full`` for M79
   * - ``kac_flow_age``
     - M63 to M66
     - ``flow_hit_before_step`` for M63, ``flow_aging`` for M64, ``flow_age_cadence`` for M65, ``flow_evict_full`` for M66
   * - ``kac_flow_front``, ``kac_flow_match``, ``kac_flow_mem``
     - M67, M69 to M71, M101
     - ``flow_random``

M64 survives its test and is proved equivalent by eqy (``dv/mutants/equiv/kac_flow_age_due.eqy``). M70 and M98 survive under the table's two waivers, each with its reason in the last column. You can run single rows with ``dv/mutants/run.sh M63 M64``.

Gate level
----------

``make gate-flow-test`` runs ``flow_basic`` on the full-size netlist of ``make synth-flow`` (or ``make synth``) in Verilator with the ASAP7 cell models and the project's macro models. The testbench is built with ``KAC_GATE`` defined, which places the netlist in the wrapper ``kac_flow_gate_top``. The wrapper keeps the names of the internal signals that some tests watch, held idle, so that the testbench compiles. The netlist keeps no RAM arrays, so the read-back uses ``READ`` at every size, and fault injection stops the test with an error. Only a test that checks through the ports alone gives a valid result on the netlist. ``flow_basic`` runs about 1,010,000 cycles there, most of them in its three read-backs of 8,192 slots.

``make gate-flow-reset`` starts the same netlist from unknown state in Icarus. Every control output must be known from the first cycle and low while reset is asserted. After each of two resets a key, a host write and a host read are offered in the first cycle. The write and the read must be taken at once, and the key only once the init sweep has ended B + 1 cycles after reset. An ``INSERT`` written during the sweep must be answered after it, and its flow must then hit. A result and both host responses are held across the second reset, which must drop them, and the registers that it clears and keeps are read back.

Neither target runs in CI. ``make synth-flow`` takes about 3 minutes, ``make gate-flow-test`` about 9.5 minutes (half of it the build) and ``make gate-flow-reset`` about 1.5 minutes.

Running a test
--------------

To run one test by hand from the repository root after ``make flow-cases``, use for example::

   build/flow/obj/Vkac_flow_tb +verilator+rand+reset+2 +verilator+seed+1 +test=flow_random \
     +case=build/flow_cases/random +key_stall=20 +sink_ready=60 +max_cycles=3000000

The 16-bucket binary is ``build/flow16/obj/Vkac_flow_tb``. Other plusargs are ``+axi_fast``, ``+sink_always`` and, for ``flow_random``, ``+commands=<n>``. The watchdog defaults to 20,000,000 cycles, and the test lists set it per test. A test prints its progress with the cycle in brackets and ends with ``PASS <test>`` or ``FAIL <test>: <reason>``. ``make run-tb_kac_flow_upd`` runs the update engine testbench.

Readings of the specification
-----------------------------

Where the interface specification leaves room, or where the testbench does not yet check as closely as it could, the testbench takes the following readings.

* A due aging step is taken within 16 cycles unless a command holds it, so the model bounds a sweep by B x (``AGE_PERIOD`` + 16) cycles and adds the cycles in which commands ran. The specification itself gives no bound on the wait behind refreshes.
* A key accepted while a ``TABLE`` write is open may be masked with either key type and may miss with either default action.
* The specification does not say where the aging scan starts after reset. ``flow_age_cadence`` takes it to start at index 0.
* A candidate is not on the path until its step takes it as victim, so a refresh may scrub it before that, and the move of such a victim writes an empty slot. ``flow_refresh_hole`` takes the step at X to have taken its victim by the next step's read of its own bucket. ``flow_refresh_search``, ``flow_refresh_moves`` and ``flow_refresh_path`` make a path slot bad only once the search has read past it.
* A slot that was on the path of a search that ended full is no longer protected. ``flow_refresh_search`` accepts its scrub by a refresh whose read came after the last search read.
* The specification allows refreshes during the search but does not require them. ``flow_refresh_search`` and ``flow_refresh_hole`` need a refresh during the search in at least one round, so an engine that held every refresh until the moves would fail them without breaking a rule.
* The tests on generated sets count the bucket words that a search reads from the engine's requests (``upd_req``), so the count of 5 x ``KICK_BOUND`` - 1 at most holds only if the engine presents each word that it reads as one granted request.
* Once aging has been on since the last reset, injected faults stay in doubt, because a refresh or a step can rewrite any word. The parity flag and the bad-slot bit are then accepted either way.

Not verified yet
----------------

* The update engine's ``chain`` and ``chain2`` tasks prove chains of at most two victims, at kick bounds 1 and 2 and 4 buckets per way (section Formal proofs). Longer chains are checked only by ``kac_flow_upd_check`` in simulation.
* Two cover points of the flow table are not hit, ``counter_wrap`` and ``step_hit_posted`` (see the table "Not hit" in section Cover points). ``upd_move_gone_victim`` is hit only in ``tb_kac_flow_upd``. At the top level a candidate would have to turn bad and be scrubbed by a refresh between the read of its bucket and the step that takes it, which no test arranges (see the last item).
* The gate-level run covers ``flow_basic`` only. On the netlist the watched internal signals are held idle and the RAM arrays are not there, so a test that watches them, or that reads the arrays directly (the snapshot of the tests on generated sets at 1,024 buckets), gives no valid result there.
* The flow table has no finished layout. ``make pnr`` lays it out whole at 64 buckets per way, because the block is past 40,000 cells, and that layout did not finish global routing. A layout at full size, which finding F4 of the design review (section Flow table) asks for, did not finish global placement. ``make synth`` includes the block at full size.
* ``flow_refresh_search``, ``flow_refresh_moves``, ``flow_refresh_hole`` and ``flow_refresh_path`` reach their cases only when the block applies a refresh while a command runs, at a time that the ports do not set, so each round is classified afterwards from the engine's requests. ``flow_refresh_path`` does not require a refresh of B during the search itself, because only a few lookahead reads lie between the step into B and the read of Y. On the present engine every round of ``flow_refresh_hole`` completes its path, so its checks of a full search are not run. Only ``flow_refresh_hole`` at timing 2 can scrub a candidate before its step takes it, and it does not require that case to occur.
