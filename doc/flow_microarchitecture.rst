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
     - Key intake, key masking by the table's key type, the CRC-32 in its own stage, and the read request of the bucket pair, raised only while ``kac_flow_match`` reports room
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
     - Key accepted into the stage-A register
   * - H
     - ``kac_flow_front``
     - Key masked by its table's key type, CRC-32 of the 38-byte message, bucket pair registered
   * - R
     - ``kac_flow_front``, ``kac_flow_mem``
     - Read request. The lookup waits here until it is granted. The grant cycle G drives both RAM addresses
   * - D
     - ``kac_flow_match``
     - Cycle G + 1. RAM data on the outputs. Majority valid, parity and table-and-key compare of the eight slots, registered with each slot's action, flow ID and age
   * - S
     - ``kac_flow_match``
     - Cycle G + 2. First hit in the order way 0 slot 0 to way 1 slot 3, result formed and pushed into the result queue, refresh posted into ``kac_flow_age``'s queue
   * - Q
     - ``kac_flow_match``
     - Result queue of eight entries, its head on the result bus

A refresh posted in stage S of a lookup granted in cycle G is in the refresh queue from cycle G + 3.

Room
~~~~

Stages D and S never stall. ``kac_flow_match`` counts the lookups granted and not yet pushed, and reports room only while the result queue and the refresh queue each have a free entry for every one of them and for one more. ``kac_flow_front`` raises its request only with room, so every push finds an entry, and back-pressure on the result bus stops lookups before their read.

Memory and arbiter
------------------

Each way is one ``kac_ram_sp`` of B words of 1,400 bits, read or written once a cycle, with its data on the outputs in the cycle after the read and held until the next read. Both ways always get the same kind of access in a cycle from one requester, with the address of each way taken from that requester.

The update engine requests with ``kac_flow_upd_req_t``: read or write, the ways enabled, a bucket per way, the write data, and for a read whether it starts a read-modify-write. A locking read granted in cycle T is followed by the engine's write in cycle T + 3, and ``kac_flow_mem`` grants no lookup in T + 1 to T + 3. Outside a lock, when both the lookup and the engine request, the arbiter grants the lookup if the last access it granted was the engine's, and the engine otherwise. The lock's write counts as the engine's access, so a lookup that waits behind a locking read is granted in the cycle after the write, and a lookup never waits more than four cycles.

The data cycle carries ``kac_flow_data_t``, which says whether the read was a lookup's or the engine's, with the lookup's tag, table, key and bucket pair.

Update engine
-------------

A read-modify-write takes four cycles: R, the locking read; D, the data cycle, in which the words and the slot status of ``kac_flow_match`` are registered; M, in which the new words are formed; and W, the write. For update reads ``kac_flow_match`` compares the slots with ``key_o`` of ``kac_flow_upd``, the table ID and masked key of the command.

The engine pops a refresh no later than the grant of its locking read. The status bits ``clean`` and ``match`` are qualified by the majority valid. ``cmd_status_o.moves`` is zero unless the outcome is inserted, the ``count_o`` events of a command come no later than one cycle after ``cmd_done_o``, and ``scrub_valid_o`` fires once for each read-modify-write that scrubs.

The engine takes its work in this order: the init sweep, then a pending refresh, then the host command, then a due aging step. A refresh is served between any two read-modify-writes of a command or after an aging step, so a long flush or move chain never keeps the refresh queue full. After a refresh, the command or step that waits goes next.

Aging step
~~~~~~~~~~

``kac_flow_age`` raises a step request with its scan index when the period has passed and the eviction queue has eight free entries. The engine takes it with a locking read of both ways at the index, and raises ``step_take_o`` in that read's grant cycle T and ``step_eval_o`` in T + 2. In cycle M it passes each of the eight slots (majority valid, clean, static, age, table ID, flow ID) to ``kac_flow_age``, which returns in the same cycle each slot's decision (clear as eviction, clear as scrub, or the new age) and pushes the evictions. A slot counts as hit when a refresh of its position is in the refresh queue in cycle M or is posted in that cycle. A lookup granted before cycle R posts its refresh by cycle M, so every hit read before the step counts.

Cuckoo path
~~~~~~~~~~~

The path holds up to 31 positions (way, bucket, slot) in flops. Each kick computes the victim's other bucket with the engine's own CRC-32, reads it without a lock, and picks the next victim or finds the free slot. The moves then run from the end of the path, each a read-modify-write that reads the destination bucket and the victim's source bucket, which lie in different ways, in the same locking read, and writes the destination only.

Front end
~~~~~~~~~

The front end has one register per stage. Stage A holds the key as accepted, with its table ID and tag. In stage H the key is masked with the key type of its table in force in that cycle, and the 38-byte message goes through ``kac_crc32``, which keeps only the low and high b bits. Stage R holds the masked lookup and its bucket pair, and the read request is raised while ``room_i`` is high. Each stage advances when the next one moves or is empty, so with no updates a key is accepted every cycle. ``key_ready_o`` stays low until ``init_done_i`` is set, which also keeps it low in reset. Both wide registers are loaded through ``kac_clkgate``. Room falls only after a grant, so a raised request is held until it is granted.

Memory unit
~~~~~~~~~~~

The arbiter is combinational, and its grants are ``lookup_ready_o`` and ``upd_gnt_o``. In every cycle both RAMs are driven by the one requester granted. A lookup reads both ways at its bucket pair, and the engine reads or writes only the ways in ``way_en``. Address and write data come from request fields that are not reset. ``data_o`` is registered and gives, in the cycle after the grant, the owner of the read, the lookup's tag, table ID and masked key, and the bucket pair of whichever requester was granted. Assertions check that the write follows its locking read exactly three cycles later, within the read's ways and buckets, and that no lookup waits more than four cycles.

Match unit
~~~~~~~~~~

In the data cycle each of the eight slots gets its majority valid, its twelve parity checks and a compare of table ID and key. For a lookup's read the compare is against the lookup's table ID and masked key, and for an engine read against ``upd_key_i``, with ``status_o`` giving the outcome in the same cycle. For lookups, each slot's hit and bad flags, action, flow ID, age and static flag are registered with the tag, table ID and bucket pair. In stage S the first hit gives the result, the parity flag is set when a bad slot was read and nothing hit, and a hit on a non-static slot with a non-zero age posts a refresh. Results enter an eight-entry clock-gated queue whose head drives the result bus. The unit counts the lookups granted and not yet pushed, at most two, and ``room_o`` is high only while both queues have an entry for each of these and one more. On an idle engine, a key accepted in cycle t has its result on the bus in cycle t + 5.
