Kerry-ACL flow table microarchitecture
======================================

The flow table ``kac_flow_top`` is built from six units around two single-port RAMs, one per way. Lookups run through a fixed pipeline that reads both ways in one cycle and never stalls after the read. One update engine is the only writer of the RAMs, and every change it makes is a read-modify-write of bucket words during which no lookup reads. The unit ports and the structures passed between them are defined in ``kac_flow_pkg``, and the behaviour at the block's ports in the Kerry-ACL flow table interface specification.

.. code-block:: text

   key bus --> kac_flow_front --> kac_flow_mem --> kac_flow_match --> result bus
               mask, CRC-32       2 way RAMs       parity, compares
               bucket pair        arbiter, lock    hit select, result queue
                                      ^                 | refresh posts
                                      |                 v
   AXI4-Lite --> kac_flow_reg --> kac_flow_upd <--> kac_flow_age
                 settings,        single writer     step timer, refresh queue,
                 commands,        commands, moves   age decisions,
                 counters         init sweep        eviction queue

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Role
   * - ``kac_flow_reg``
     - Host registers on the shared ``kac_axil_slave``. Holds the table settings, aging settings, kick bound, command staging, status, read-back and counters. Hands one command at a time to the update engine and gives the ``COMMAND`` write its response when the command is done. Pops the eviction queue on a read of ``EVICT``
   * - ``kac_flow_front``
     - Key intake, with the key masked by its table's key type and hashed by the CRC-32 in the cycle of its acceptance, and the read request of the bucket pair, raised only while ``kac_flow_match`` reports room
   * - ``kac_flow_mem``
     - The two way RAMs behind ``kac_ram_sp``, the arbiter between lookup reads and the update engine, and the read-modify-write lock
   * - ``kac_flow_match``
     - In the data cycle of every read: majority valid, parity and key compare of the eight slots. For lookups, hit select, result, refresh posts and the result queue; for update reads, the slot status passed to ``kac_flow_upd``
   * - ``kac_flow_upd``
     - The only writer. Init sweep, refreshes, host commands with the cuckoo search and moves, and aging steps, one read-modify-write at a time, with its own CRC-32 for victims and commands, and the occupancy count
   * - ``kac_flow_age``
     - Step timer and scan index, refresh queue, the age decisions of a step, and the eviction queue

Lookup pipeline
---------------

A lookup takes these stages, one cycle each when nothing waits.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Stage
     - Unit
     - Work
   * - A
     - ``kac_flow_front``
     - Key accepted, masked by its table's key type and hashed (CRC-32 of the 38-byte message), and registered with its bucket pair
   * - R
     - ``kac_flow_front``, ``kac_flow_mem``
     - Read request. The lookup waits here until it is granted. The grant cycle G drives both RAM addresses
   * - D
     - ``kac_flow_match``
     - Cycle G + 1. RAM data on the outputs. Majority valid, parity and table-and-key compare of the eight slots, and the first hit in the order way 0 slot 0 to way 1 slot 3. Only the hit slot's action, flow ID and refresh position are registered
   * - S
     - ``kac_flow_match``
     - Cycle G + 2. Result formed, with the table's default action on a miss, and pushed into the result queue. Refresh posted into ``kac_flow_age``'s queue
   * - Q
     - ``kac_flow_match``
     - Result queue of eight entries, its head on the result bus

A refresh posted in stage S of a lookup granted in cycle G is in the refresh queue from cycle G + 3.

Room
~~~~

Stages D and S never stall. ``kac_flow_match`` counts the lookups granted and not yet pushed, and reports room only while the result queue and the refresh queue each have a free entry for every one of them and for one more. ``kac_flow_front`` raises its request only with room, so every push finds an entry, and back-pressure on the result bus stops lookups before their read.

Memory and arbiter
------------------

Each way is one ``kac_flow_ram`` of B words of 1,400 bits, read or written once a cycle, with its data on the outputs in the cycle after the read and held until the next read of that way. Both ways always get the same kind of access in a cycle from one requester, with the address of each way taken from that requester.

The update engine requests with ``kac_flow_upd_req_t``: read or write, the ways enabled, a bucket per way, the write data, and for a read whether it starts a read-modify-write. A locking read granted in cycle T is followed by the engine's write in cycle T + 3, and ``kac_flow_mem`` grants no lookup in T + 1 to T + 3. Outside a lock, when both the lookup and the engine request, the arbiter grants the lookup if the last access it granted was the engine's, and the engine otherwise. The lock's write counts as the engine's access, so a lookup that waits behind a locking read is granted in the cycle after the write, and a lookup never waits more than four cycles.

The data cycle carries ``kac_flow_data_t``, which says whether the read was a lookup's or the engine's, with the lookup's tag, table, key and bucket pair.

Update engine
-------------

A read-modify-write takes four cycles: R, the locking read; D, the data cycle, in which the slot status of ``kac_flow_match`` is registered; M, in which the plan for each slot is decided; and W, the write. For update reads ``kac_flow_match`` compares the slots with ``key_o`` of ``kac_flow_upd``, the table ID and masked key of the command.

The engine keeps no copy of the words that it changes. In cycle W it forms each slot of the write data from the RAM outputs: as read with its valid copies set, with a new age, cleared, with the new flow, or with the victim of a move taken from the other way's output. This relies on the read data of ``kac_flow_mem`` staying unchanged from cycle D to cycle W of a locked read-modify-write. It holds because the RAMs keep their outputs between reads and a write leaves them unchanged, and because the lock lets neither a lookup nor the engine read before the write. The assertion ``upd_rmw_data_held`` checks it in simulation. If ``kac_flow_mem`` ever registers its read data or reads during a lock, the engine must keep a copy of the words again.

The write data of a read request is not defined, because it follows the RAM outputs, which a lookup can change while the engine waits for its grant. Only the control fields and the buckets of a request are held until the grant.

The engine pops a refresh no later than the grant of its locking read. The status bits ``clean`` and ``match`` are qualified by the majority valid. ``cmd_status_o.moves`` is zero unless the outcome is inserted, the ``count_o`` events of a command come no later than one cycle after ``cmd_done_o``, and ``scrub_valid_o`` fires once for each read-modify-write that scrubs.

The engine takes its work in this order: the init sweep, then a pending refresh, then the host command, then a due aging step. A refresh is served between any two read-modify-writes of a command or after an aging step, so a long flush or move chain never keeps the refresh queue full. After a refresh, the command or step that waits goes next.

Aging step
~~~~~~~~~~

``kac_flow_age`` raises a step request with its scan index one cycle before the period has passed, when the eviction queue has eight free entries (see Aging unit). The engine takes it with a locking read of both ways at the index, and raises ``step_take_o`` in that read's grant cycle T and ``step_eval_o`` in T + 2. In cycle M it passes each of the eight slots (majority valid, clean, static, age, table ID, flow ID) to ``kac_flow_age``, which returns in the same cycle each slot's decision (clear as eviction, clear as scrub, or the new age) and pushes the evictions. A slot counts as hit when a refresh of its position is in the refresh queue in cycle M or is posted in that cycle. A lookup granted before cycle R posts its refresh by cycle M, so every hit read before the step counts.

Bucket buffer
~~~~~~~~~~~~~

The engine has one bucket buffer of 1,400 bits, loaded through ``kac_clkgate`` in cycle D of the reads that need a word after their data cycle. These are the first read-modify-write of ``INSERT`` (its way-0 word, where a search starts), the read again at the start of each search step, and the reads of ``SEARCH`` and ``READ``. The data of a read without a lock is only sure in cycle D, because a lookup can read in the next cycle. ``SEARCH`` therefore reads its way-0 bucket and then its way-1 bucket, and the second read loads the buffer only when the first found no clean match. One slot select on the buffer feeds both the CRC (the candidate being hashed) and the slot returned in ``cmd_status_o``. The CRC takes the command key from ``key_o`` directly, so the engine holds no second copy of the key.

Cuckoo path
~~~~~~~~~~~

The search is the one-bucket lookahead of the interface specification (section Cuckoo search and moves). Its state is the path of up to 31 victims (way, bucket, slot) in flops, the current bucket (way and index, with its word in the bucket buffer), the candidates of the step left to try, the LFSR start slot of the step, the slot whose lookahead is in flight, and the slot and other bucket of the step's first candidate.

A step begins in cycle M of the read that brought the current bucket into the buffer. Its candidates are the valid, clean slots that hold no victim, and the start slot is the low two bits of the LFSR in that cycle. The first candidate takes a hash cycle H, in which its table ID and key are hashed from the buffer and its other bucket goes straight to the read request, followed by R, D and M of a read without a lock. In cycle M the bucket read is judged. A slot whose valid is clear and that holds no victim completes the path with this candidate as the last victim. Otherwise the next candidate is looked up. After the last candidate the first one is pushed as a victim, unless that would be victim K, in which case the search ends with outcome full. Its other bucket is read again into the buffer, which begins the next step.

The CRC is idle while a lookahead reads, so the next candidate of the step is hashed in the lookahead's cycle D and its bucket registered. When that lookahead finds no free slot and no refresh waits, cycle M issues the next lookahead read at once. When a refresh waits, the engine goes through a hash cycle instead, in which the refresh takes its turn, and the candidate is hashed again there with the same result.

With no refresh and no wait for a lookup, the first lookahead of a step takes four cycles (H, R, D, M) and each further one three (R, D, M), and reading a bucket again takes four (an idle cycle, R, D, M). The first read-modify-write of ``INSERT`` takes six cycles from the command, including the hash cycles before and after it, and each move takes four.

The moves then run from the end of the path. Each is a read-modify-write whose locking read takes the receiving bucket and the victim's bucket, which lie in different ways, and whose write takes the receiving bucket only. The victim is copied from the other way's RAM output with age 0 and with its body and body parity as read, so a victim that has turned bad keeps its bad parity in its new slot. The last victim's slot is chosen in cycle M of its move as the lowest slot of its other bucket whose valid is clear and that holds no victim. A refresh can only clear slots, so such a slot always exists. The new flow is written last, into the first victim's slot, by a read-modify-write of the way-0 bucket alone.

Held victims
~~~~~~~~~~~~

A victim's slot is held from the cycle M that puts it on the path until the move that overwrites it. During the search every path entry is held. The moves count ``move_q`` down from the path length, and the move at ``move_q`` overwrites entry ``move_q`` (the last victim's move, at the path length, overwrites a free slot instead), so during the moves the entries up to ``move_q`` are held.

In cycle M of every write made while an ``INSERT`` runs, its own moves and refreshes alike, the engine compares the held entries with the written bucket and plans each held slot as kept: written back as read with its valid copies set, and never counted as a scrub or reported in ``SCRUB_POS``. A refresh whose target is a held, clean slot still gives it age 0. Other bad slots of the same word are scrubbed and counted as usual. So a victim that was valid when its step took it is still valid when its move reads it.

A candidate is not held before its step takes it. If it turns bad during the step and a refresh of the current bucket scrubs it, the step can still take the now empty slot as its victim, because the search does not read the current bucket again. The move of such a victim writes its receiving slot empty, so that no flow is made from the zeros, and the chain completes as planned.

These assertions check the rules:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Checks
   * - ``upd_path_not_scrubbed``
     - No write clears or scrubs a held slot other than the slot that a move takes over
   * - ``upd_path_kept``
     - In cycle W every held slot that was valid is written with its body and body parity as read and its valid copies set
   * - ``upd_search_reads``
     - The search reads at most 5 K - 1 bucket words

Command time
~~~~~~~~~~~~

Every access of a command can follow one refresh, and every read can wait one cycle for a lookup, so an access and the refresh before it take at most ten cycles. With B buckets per way and kick bound K, a command ends within max(10 B + 1, 60 K + 12) cycles of being taken. A flush makes B read-modify-writes. An ``INSERT`` makes its first read-modify-write with the two hash cycles around it (12 cycles). The search then reads at most 5 K - 1 bucket words (four lookahead reads in each of K steps and a read again at the start of every step but the first), and the moves make at most K + 1 read-modify-writes, so at most 6 K accesses follow the first. The assertion ``upd_command_time`` checks the bound.

At the host port, ``kac_flow_reg`` raises ``cmd_valid_o`` in the cycle after it accepts the ``COMMAND`` write. The engine takes the command within ten cycles, behind at most an aging step or refresh already running and one refresh, and ``kac_flow_reg`` gives the write response in the cycle after ``cmd_done_o``. After the init sweep the response therefore comes within max(10 B + 1, 60 K + 12) + 12 cycles of the write's acceptance.

Front end
---------

The front end masks and hashes a key in the cycle of its acceptance. The key is masked with the key type of its table in force in that cycle, and the 38-byte message goes through ``kac_crc32``, which keeps only the low and high b bits. Stage R registers the masked lookup with its bucket pair through ``kac_clkgate``, and the read request is raised while ``room_i`` is high. A key is accepted when stage R is empty or is granted in the same cycle, so with no updates a key is accepted every cycle. ``key_ready_o`` stays low until ``init_done_i`` is set, which also keeps it low in reset. Room falls only after a grant, so a raised request is held until it is granted.

The path from the key ports through the mask and the CRC-32 ends at the stage R register. After synthesis it arrives at about 1.25 ns of the 3.125 ns cycle at the slow corner, the input delay of the constraints included.

Memory unit
-----------

The arbiter is combinational, and its grants are ``lookup_ready_o`` and ``upd_gnt_o``. In every cycle both RAMs are driven by the one requester granted. A lookup reads both ways at its bucket pair, and the engine reads or writes only the ways in ``way_en``. Address and write data come from request fields that are not reset. ``data_o`` is registered and gives, in the cycle after the grant, the owner of the read, the lookup's tag, table ID and masked key, and the bucket pair of whichever requester was granted. Assertions check that the write follows its locking read exactly three cycles later, within the read's ways and buckets, that the read data of a locking read stay on ``rdata_o`` until the cycle after its write, and that no lookup waits more than four cycles.

``kac_flow_ram`` splits a way into rows of 256 words, one ``kac_ram_sp`` per row, which maps onto one row of six 256 x 256 macros. An access enables only the row that its upper address bits select. Each row keeps its own last read on its outputs, and a one-hot register of the row last read selects the way's output with an AND-OR of the four rows. This select takes about two cells per bit after synthesis, where the encoded row multiplexer of the generic tiling in ``kac_ram_macro`` takes about seven. The simulation model of ``kac_flow_ram`` holds the whole way in one array, ``mem``, which the testbench reads and writes directly.

Match unit
----------

In the data cycle each of the eight slots gets its majority valid, its twelve parity checks and a compare of table ID and key. For a lookup's read the compare is against the lookup's table ID and masked key, and for an engine read against ``upd_key_i``, with ``status_o`` giving the outcome in the same cycle. For lookups the first hit is also chosen in the data cycle, and only its action, flow ID and position are registered, with the tag, the table ID, the hit and parity flags and whether it posts a refresh. In stage S the result takes the table's default action on a miss, and a hit on a non-static slot with a non-zero age posts a refresh. Results enter an eight-entry clock-gated queue whose head drives the result bus. The unit counts the lookups granted and not yet pushed, at most two, and ``room_o`` is high only while both queues have an entry for each of these and one more. On an idle engine, a key accepted in cycle t has its result on the bus in cycle t + 4.

The data cycle therefore runs from the RAM outputs through the row select, the parity and compare trees and the hit select into the stage S register. After synthesis it takes about 1.1 ns of the 3.125 ns cycle at the slow corner with ideal wires. If the wires of the macro field at layout leave it short, the hit select moves back into stage S, where all eight slots are then registered, at a cost of about 110 cells in a synthesis of the unit alone.

Aging unit
----------

The step timer counts the cycles since the last take, or since aging was enabled, starting from 2 at that cycle. Its compare with ``AGE_PERIOD`` is registered, so the step request rises AGE_PERIOD - 1 cycles after the last take. The engine takes a step one cycle after the request at the earliest, so a step that does not wait is taken exactly AGE_PERIOD cycles after the one before. The timer keeps counting while a due step waits, and saturates, so that a period written during the wait is compared with the whole time since the last take. A step can still be taken after the request falls, because the engine commits to a step one or more cycles before its grant. This happens only when aging is disabled or the period raised in those cycles. The request is also held off for two cycles after each take, so that the eviction level counted for the next step includes the pushes of the last one.

The refresh queue has eight entries and the eviction queue sixteen, each entry a register loaded through its own ``kac_clkgate``. The evictions of a step go to consecutive entries from the tail. An eviction is routed to lane (tail + n) modulo 8, where n is the number of evictions before it in the order way 0 slot 0 to way 1 slot 3. Queue entry e loads from lane e modulo 8, so an entry chooses only between its lane and holding. Assertions check that no lane gets two evictions in a step, that steps are taken at least a period apart while the period and the enable hold, and that the queue pointers agree with their counts.
