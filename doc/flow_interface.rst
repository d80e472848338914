Kerry-ACL flow table interface specification
============================================

The flow table is an exact-match table of five-tuple flows. For a key and a table ID it returns the 16-bit action and 16-bit flow ID of the stored flow with that table ID and key, or a miss with the table's default action. It holds up to 8,192 flows in any mix of IPv4 and IPv6 keys across eight run-time tables. You install and remove flows with commands on an AXI4-Lite port, and the block places them itself by cuckoo hashing with two ways and four slots per bucket, moving resident flows to their other bucket to make room. Flows that no lookup hits for a set time can be aged out, and their table IDs and flow IDs are reported to you. This document gives everything that can be seen at the ports, and it is the reference for software and for the testbench.

Ports
-----

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni``, asserted asynchronously and deasserted synchronously to ``clk_i``. Every other port is synchronous to the rising edge of ``clk_i``.

.. list-table:: Key bus
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``key_valid_i``
     - in
     - 1
     - A key is offered
   * - ``key_ready_o``
     - out
     - 1
     - The block accepts the key in this cycle
   * - ``key_table_i``
     - in
     - 3
     - Table ID
   * - ``key_tag_i``
     - in
     - 8
     - Tag, returned with the result
   * - ``key_i``
     - in
     - 296
     - Five-tuple key in the classifier's key format (below)

.. list-table:: Result bus
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``res_valid_o``
     - out
     - 1
     - A result is offered
   * - ``res_ready_i``
     - in
     - 1
     - The receiver takes the result in this cycle
   * - ``res_tag_o``
     - out
     - 8
     - Tag of the key
   * - ``res_hit_o``
     - out
     - 1
     - A flow was found
   * - ``res_action_o``
     - out
     - 16
     - The flow's action on a hit, the table's default action on a miss
   * - ``res_flow_id_o``
     - out
     - 16
     - The flow's flow ID on a hit, zero on a miss
   * - ``res_parity_error_o``
     - out
     - 1
     - A slot read by the lookup had a parity error and no clean slot hit. The result is then a miss

The host port has the signals of the classifier's host port (Kerry-ACL interface specification, section Ports) with a 12-bit byte address and 32-bit data: ``s_axi_awvalid_i``, ``s_axi_awready_o``, ``s_axi_awaddr_i``, ``s_axi_awprot_i``, ``s_axi_wvalid_i``, ``s_axi_wready_o``, ``s_axi_wdata_i``, ``s_axi_wstrb_i``, ``s_axi_bvalid_o``, ``s_axi_bready_i``, ``s_axi_bresp_o``, ``s_axi_arvalid_i``, ``s_axi_arready_o``, ``s_axi_araddr_i``, ``s_axi_arprot_i``, ``s_axi_rvalid_o``, ``s_axi_rready_i``, ``s_axi_rdata_o`` and ``s_axi_rresp_o``. The protection inputs are ignored, every write updates all 32 bits whatever its strobes, and a response is OKAY (0) or SLVERR (2).

The top level ``kac_flow_top`` has one parameter, ``Buckets``, the number of buckets per way, a power of two from 4 to 1,024. It is 1,024 in the product, which holds 2 x 1,024 x 4 = 8,192 flows. Smaller builds are used by tests. The ``PARAMS`` register reports it. Below, B is the number of buckets per way and b = log2(B).

Bus rules
~~~~~~~~~

The key bus and the result bus follow the usual valid/ready rules. A transfer takes place in a cycle where valid and ready are both high. Once valid is asserted, it stays asserted and the payload stays stable until the transfer. Ready may depend on valid.

Results leave in the order in which their keys were accepted, exactly one result for every accepted key. The receiver may hold ``res_ready_i`` low for any number of cycles. The block then stops accepting keys once its result queue is full, and resumes without loss. With results held it takes at most nine keys, eight for the result queue and one waiting for room. ``key_ready_o`` can also be low while the update engine uses the flow memory, but a lookup that has been accepted reads the memory within four cycles of the update engine's claim, as long as the result bus is not stalled and eight refreshes are not waiting to be applied. Lookups that hit aged flows faster than their refreshes are applied are slowed to the rate of the refreshes.

The host port accepts one write and one read at a time. A write is accepted when both its address and its data are present, in the same cycle for both channels. Its response is given after the write has taken full effect, and for ``COMMAND`` after the command has completed, which may take thousands of cycles. A read is answered in a later cycle, and reads are answered while a command runs. A read and a write may be accepted in the same cycle. A read of a register in the cycle its write takes effect returns the old or the new value, the order being free.

Keys and tables
---------------

The key has the classifier's five-tuple layout, most significant field first.

.. list-table:: Key fields
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 295:168
     - source address
     - IPv6 address, or an IPv4 address in bits 199:168
   * - 167:40
     - destination address
     - IPv6 address, or an IPv4 address in bits 71:40
   * - 39:24
     - source port
     -
   * - 23:8
     - destination port
     -
   * - 7:0
     - protocol
     -

Each table has a key type, IPv4 or IPv6, and a default action, both in its ``TABLE`` register. In a table of type IPv4 the upper 96 bits of both addresses are ignored: they are set to zero before the key is hashed, compared or stored. The result is the masked key. A flow is identified by its table ID and its masked key, and the table holds at most one flow for each.

The key type applies to every key and every command of the table, including flows already stored. If you change the key type of a table that holds flows, those flows stay as they were stored. After a change from IPv4 to IPv6, a stored flow is still found by the keys whose address bits 127:32 are zero. After a change from IPv6 to IPv4, a stored flow whose address bits 127:32 were not all zero can no longer be found, deleted or replaced by a key, only removed by ``INVALIDATE``, a flush or aging. Flush a table before you change its key type.

Lookups
-------

A lookup reads both buckets of its key in one cycle. A slot hits when its valid is set, its parity is correct, and its table ID and key equal the lookup's table ID and masked key. A hit returns the slot's action and flow ID with ``res_hit_o`` set. Otherwise the result is a miss with the table's default action and a flow ID of zero. When any of the eight slots read has its valid set and a parity error and no slot hits, ``res_parity_error_o`` is set. The table never holds two clean slots with the same table ID and masked key except during a move (below), when both hold the same flow, so a lookup has at most one answer.

A key is masked with the key type in force in the cycle of its acceptance, and a miss takes the default action in force a few cycles later, when its result is formed. So a ``TABLE`` write meets the keys accepted shortly before its response in either setting, the order being free. To be sure of the new setting, send the key after the write response.

A hit on a non-static slot whose age is not zero posts a refresh, which later sets the slot's age to zero (see Aging). Lookups never wait on the host port and never change the table otherwise.

Flow memory
-----------

The flow memory has two ways, each of B buckets. A bucket word holds four slots, slot 0 in bits 349:0 and slot s in bits 350s + 349 to 350s. A flow can live in any slot of its way-0 bucket or of its way-1 bucket.

Hash
~~~~

The hash of a flow is zlib's CRC-32 (the reflected IEEE 802.3 polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF) over 38 bytes: first a byte holding the table ID in its bits 2:0 with bits 7:3 zero, then the 37 bytes of the masked key from its most significant byte (key bits 295:288) to its least significant byte (key bits 7:0). The way-0 bucket is the low b bits of the CRC, and the way-1 bucket the high b bits, bits 31 to 32 - b. For B = 1,024 that is bits 9:0 and bits 31:22. In Python, ``crc = zlib.crc32(bytes([table]) + masked_key.to_bytes(37, 'big'))``.

Slot layout
~~~~~~~~~~~

A slot has 350 bits.

.. list-table:: Slot fields
   :header-rows: 1
   :widths: 18 26 56

   * - Bits
     - Field
     - Meaning
   * - 349:347
     - valid copies
     - Three copies of the valid bit. The slot is valid when at least two are set
   * - 346
     - age parity
     - Parity of the age
   * - 345:343
     - age
     - Aging count, 0 to 7
   * - 342:332
     - body parity
     - Bit 332 + s is the parity of body slice s
   * - 331
     - static
     - The flow is never aged
   * - 330:328
     - table ID
     -
   * - 327:312
     - action
     -
   * - 311:296
     - flow ID
     -
   * - 295:0
     - key
     - The masked key

The body is bits 331:0 of the slot. Body slice s, for s from 0 to 9, is body bits 32s + 31 to 32s, and slice 10 is body bits 331:320. Each parity bit, the age parity included, is set so that the exclusive OR of its bits and the parity bit is zero. A slot is clean when every one of its 12 parity bits is correct. Parity is checked only in valid slots, and the fields of a slot whose valid is clear are ignored. A valid slot with a parity error is called a bad slot. A single flipped bit is always detected in a valid slot, and a single flipped valid copy is corrected by the majority.

An empty slot, as written by the block, is all zeros. Every write of a bucket word rewrites each slot in one of these ways: a new or changed flow with all three valid copies set and all parity bits computed, an age change that sets all three valid copies, writes the new age and its parity and copies the body and the body parity as read, a clear to all zeros, or a slot that the operation leaves alone, which is written back as read with its three valid copies set to their majority. A slot whose majority valid is clear is always written as all zeros.

Commands
--------

You run a command by writing its operands into the staging registers and then writing its code into ``COMMAND``. The write response of ``COMMAND`` follows the completion of the command, so the next command can be written as soon as it arrives. After the init sweep, the response comes within max(10 B + 1, 60 x ``KICK_BOUND`` + 12) + 12 cycles of the write's acceptance, where B is the number of buckets per way, whatever the lookups, refreshes and aging steps do meanwhile. One command runs at a time, and further host writes wait until it has completed. ``STATUS`` then holds the outcome, and ``RESULT_POS`` and the read-back registers hold what the command returns. Lookups go on at their full rate while a command runs, apart from the memory cycles that the command takes.

A write of a code that is not listed, or of ``READ`` or ``INVALIDATE`` with a position whose bucket field is B or more, is answered SLVERR and has no other effect: no command starts and ``STATUS``, ``RESULT_POS`` and the read-back registers keep their values.

.. list-table:: Commands
   :header-rows: 1
   :widths: 8 16 20 56

   * - Code
     - Command
     - Operands
     - Effect and outcome
   * - 1
     - ``INSERT``
     - table, key, action, flow ID, static
     - If a clean slot of the key's two buckets holds the flow, its action, flow ID and static flag are replaced, its age is kept, and the outcome is updated. Otherwise the flow is written with age 0 into a free slot (below) and the outcome is inserted. When both buckets are full, the cuckoo search runs, and if it finds no path within the kick bound, nothing is written and the outcome is full
   * - 2
     - ``DELETE``
     - table, key
     - Clears the clean slot that holds the flow (deleted), or finds none (not found)
   * - 3
     - ``SEARCH``
     - table, key
     - Finds the clean slot that holds the flow and returns it in the read-back registers with its position (found), or finds none (not found). Writes nothing
   * - 4
     - ``READ``
     - position
     - Returns the slot at the position, valid or not, in the read-back registers, with whether it is clean (done). Writes nothing
   * - 5
     - ``INVALIDATE``
     - position
     - Clears the slot at the position whatever it holds (done). A bad slot cleared this way is also counted as a scrub
   * - 6
     - ``FLUSH_TABLE``
     - table
     - Clears every valid slot of the table, bad slots of any table included (done)
   * - 7
     - ``FLUSH_ALL``
     -
     - Clears every slot (done)

.. list-table:: Outcomes in ``STATUS``
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Outcome
     - Meaning
   * - 0
     - none
     - No command has completed since reset
   * - 1
     - inserted
     - ``INSERT`` wrote a new flow. ``RESULT_POS`` is its position, and the moves field counts the flows moved to make room
   * - 2
     - updated
     - ``INSERT`` replaced a stored flow. ``RESULT_POS`` is its position
   * - 3
     - full
     - ``INSERT`` found no room. The table is unchanged apart from scrubs
   * - 4
     - deleted
     - ``DELETE`` cleared the flow. ``RESULT_POS`` was its position
   * - 5
     - not found
     - ``DELETE`` or ``SEARCH`` found no clean slot holding the flow
   * - 6
     - found
     - ``SEARCH`` found the flow. ``RESULT_POS`` is its position
   * - 7
     - done
     - ``READ``, ``INVALIDATE``, ``FLUSH_TABLE`` or ``FLUSH_ALL`` completed

Read-modify-writes
~~~~~~~~~~~~~~~~~~

The block changes the table only with read-modify-writes of bucket words. Each reads one bucket word, or the two words at the same index or of a flow's pair in both ways, changes slots and writes the words back. No lookup reads the memory between the read and the write of one read-modify-write, so a lookup sees a bucket pair either before or after each one. Every read-modify-write clears each bad slot of the words it writes and counts it as a scrub. ``SCRUB_POS`` then records the position of the first of them, way 0 before way 1 and then by slot. A scrub of a slot counts it out of the occupancy. This holds also for the slot that a command targets: a bad slot that ``INVALIDATE`` clears, or that ``INSERT`` takes as its free slot, is counted as a scrub. The one exception is a slot on the path of a running ``INSERT`` (see Cuckoo search and moves).

The commands use these read-modify-writes and reads.

- ``INSERT`` reads and writes the key's two buckets at once. If a clean slot holds the flow, it is updated. Otherwise, if either bucket has a free slot, the flow goes into the bucket with more free slots, the way-0 bucket on a tie, in its lowest free slot. Here a free slot is one whose valid is clear or a bad slot, because this same write clears the bad slot, so the flow can take its place. When neither bucket has a free slot, the words are written back unchanged, and the cuckoo search starts from the words as read.
- ``DELETE`` reads and writes the key's two buckets at once, and ``FLUSH_TABLE`` and ``FLUSH_ALL`` read and write each pair of buckets with the same index in turn, from 0 to B - 1.
- ``INVALIDATE`` reads and writes the one bucket of the position.
- ``SEARCH`` reads the key's two buckets and ``READ`` reads the one bucket of the position. Neither writes, so neither scrubs.

A command that met a bad slot in any word that it read sets the bad-slot bit of ``STATUS``. For ``READ`` that is the slot read, when it is bad.

Cuckoo search and moves
~~~~~~~~~~~~~~~~~~~~~~~

The search builds a path of victims. It starts at the new flow's way-0 bucket and looks one bucket ahead at each step. In the current bucket the candidates are the slots that are valid, clean and not already on the path, taken in the order s, s + 1, s + 2, s + 3 (modulo 4) for a start slot s drawn from a free-running LFSR once per step. For each candidate in turn, the candidate's other bucket is computed from its table ID and key by the same hash and is read. The first candidate whose other bucket has a free slot becomes the last victim, and the path is complete. Here a free slot is one whose valid is clear and that is not the old slot of a victim on the path. A bad slot is neither free nor a candidate. When no candidate's other bucket has a free slot, the first candidate becomes the victim of this step, and the search goes on from its other bucket. The search reads that bucket again before it takes its candidates, and judges every bucket by its latest read.

The search ends with outcome full when the step that picks the ``KICK_BOUND``-th victim finds no candidate with a free slot in its other bucket, or at once when the current bucket has no candidate. Each slot is therefore on the path at most once, and the search ends within ``KICK_BOUND`` victims. Every step reads up to four lookahead buckets, and every step but the first also reads its current bucket again, so a search reads at most 5 x ``KICK_BOUND`` - 1 bucket words. The search only reads, and a failed search writes nothing.

When the path is complete with n victims, the block makes n + 1 read-modify-writes, from the end of the path back to its start. The last victim is written into the lowest free slot of its other bucket, as read by its move. Such a slot exists, because the search found one and a refresh can only clear slots. Then each earlier victim is written into the slot of its other bucket that the next victim left, and last the new flow is written into the first victim's slot. Each move reads the victim from its current slot in the same cycle as it reads the bucket that it is written to, which is in the other way. So each victim is copied into its new slot before its old slot is overwritten, and every flow installed before the command is in at least one of its buckets in every cycle. For a few cycles a moved flow is in both slots, and a lookup then hits either copy, which hold the same flow. A moved flow is written with age 0, and its body and body parity are copied as read. A move reads the victim's bucket and the bucket that receives it, and writes only the bucket that receives it. A slot that a move overwrites is not counted as a scrub, even when it has turned bad, because its flow lives on in its new slot. A path that has started to move always completes. ``STATUS`` reports the number of victims moved in its moves field.

Refreshes can change ages and scrub bad slots during the search and the moves, but no read-modify-write scrubs a slot on the path. A victim's slot is left as read, bad or not, from the step that takes it as victim until the move that overwrites it, so every victim is moved. A victim that has become bad since the search keeps its bad body parity in its new slot, and the aging scan or a later write of that bucket scrubs it. Nothing else changes the table while a command runs. A candidate is not on the path until its step takes it as victim. If it turns bad and a refresh scrubs it before that, the step can still take the emptied slot, because the search does not read the current bucket again, and the move of that victim then writes its receiving slot empty. No flow is lost, because the scrubbed flow was already counted out, and the moves field counts that victim.

Aging
-----

Aging is off after reset. When ``AGE_CTRL`` enables it, the block runs an aging step every ``AGE_PERIOD`` cycles. The steps visit the bucket index 0, 1, ... B - 1 and wrap, so a sweep of the table takes B periods. A step is a read-modify-write of the two buckets at its index, one in each way. For each slot of the two words it does the following.

- A bad slot is cleared and counted as a scrub.
- A valid, clean, static slot is left alone.
- A valid, clean, non-static slot with a refresh pending gets age 0. A hit on a slot whose age is not zero posts a refresh, and a hit whose read came before the step's read counts even when its refresh has not yet been applied. A hit on a slot whose age is zero posts nothing.
- Any other valid, clean, non-static slot gets its age plus one. When that value reaches or passes ``AGE_LIMIT``, the slot is cleared instead, counted as an eviction and out of the occupancy, and its table ID and flow ID are pushed into the eviction queue, way 0 before way 1 and slot 0 first.

The period counter restarts when a step is taken, so steps are taken at least ``AGE_PERIOD`` cycles apart. When nothing makes a step wait, each step is taken exactly ``AGE_PERIOD`` cycles after the one before, and its read-modify-write follows within eight cycles. A write of ``AGE_PERIOD`` applies at once to the wait for the next step, counted from the last step taken. A due step waits while the eviction queue has fewer than eight free entries, while a command runs, and behind pending refreshes. While it waits no further step is due, so no step is skipped and no eviction report is lost, and the sweep is slowed. Disabling aging stops steps that are not yet taken and keeps the scan index. A step that was already due when the write of ``AGE_CTRL`` was accepted may still be taken. Setting the enable while aging is off restarts the period counter. A write that leaves it set does not. ``AGE_LIMIT`` applies to the steps taken after its write.

A hit on a valid, non-static slot whose age is not zero posts a refresh of its position, and the block sets that slot's age to zero with a read-modify-write of the one bucket. A refresh applies only to a valid, clean slot and leaves its other fields as they are. A refresh that names a slot whose flow has moved or been deleted since the hit changes the age of what is there now, which can only delay an eviction. Refreshes are never dropped.

Only aging steps raise ages, and refreshes and moves only clear them. So, with a limit L of 2 or more, a flow hit within the last L - 1 sweeps is never evicted, and a non-static flow that is not hit is evicted by the L-th step at its buckets' index after its last hit, insertion or move. That is at most L sweeps, plus the time that steps waited, after its last hit. A static flow is never evicted. A flow updated by ``INSERT`` keeps its age. With ``AGE_LIMIT`` 1 every non-static flow is evicted at the first step at its index after its insertion or move, whatever its hits, because a hit on a slot of age zero posts no refresh.

Eviction queue
~~~~~~~~~~~~~~

The eviction queue holds 16 reports. A read of ``EVICT`` returns the oldest report and removes it, or returns zero when the queue is empty. ``EVICT_LEVEL`` gives the number of reports held. A report pushed in the cycle of a read of ``EVICT`` is not lost: that read returns the oldest report held before the cycle, or zero if there was none, and the new report is returned by a later read.

Occupancy and counters
----------------------

``OCCUPANCY`` is the number of valid slots, counted by the majority valid. It goes up by one with each inserted flow and down by one with each deletion, invalidation, flush, eviction and scrub of a slot whose majority valid was set. A move does not change it, although for a few cycles the moved flow is in two slots.

The counters are 32 bits wide, wrap, and are cleared only by reset.

.. list-table:: Counters
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Counts
   * - ``LOOKUPS``
     - Results as they leave on the result bus
   * - ``HITS``
     - Results that leave with ``res_hit_o`` set
   * - ``PARITY_ERRORS``
     - Results that leave with ``res_parity_error_o`` set
   * - ``INSERTIONS``
     - ``INSERT`` commands with outcome inserted
   * - ``FAILED_INSERTIONS``
     - ``INSERT`` commands with outcome full
   * - ``DELETIONS``
     - ``DELETE`` commands with outcome deleted
   * - ``EVICTIONS``
     - Flows evicted by aging steps
   * - ``SCRUBS``
     - Bad slots cleared by any read-modify-write

A counter or ``OCCUPANCY`` read includes every event of the commands whose write response came before the read address was accepted, and every result that left before it. An event in the cycle of the read may or may not be included. Events after that cycle are not included.

Registers
---------

Addresses are byte addresses. Every register is 32 bits wide, and bits not listed read as zero and are ignored on write. An address not in the table below, or not a multiple of four, is unmapped. An access to an unmapped address is answered SLVERR, a write to it has no effect, and a read returns zero. Writes to read-only registers have no effect and are answered OKAY.

.. list-table:: Registers
   :header-rows: 1
   :widths: 14 22 8 56

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4B464C57
   * - 0x004
     - ``VERSION``
     - RO
     - [31:16] major version, [15:0] minor version, in the classifier's format. The flow table first appears in release 1.2 and reads 0x00010002
   * - 0x008
     - ``PARAMS``
     - RO
     - [15:0] buckets per way B, [23:16] slots per bucket (4), [31:24] ways (2)
   * - 0x00C
     - ``STATUS``
     - RO
     - [3:0] outcome of the last completed command, [4] busy: a ``COMMAND`` write has been accepted and its command has not completed, [5] bad slot met by the last command, [12:8] flows moved by the last ``INSERT`` with outcome inserted, zero otherwise, [19:16] code of the last completed command
   * - 0x010
     - ``COMMAND``
     - WO
     - [3:0] command code. Reads return zero
   * - 0x014
     - ``KICK_BOUND``
     - RW
     - [4:0] largest number of victims on a cuckoo path, 1 to 31. A write of 0 is stored as 1. Reset value 16
   * - 0x018
     - ``AGE_CTRL``
     - RW
     - [0] aging enabled, [10:8] ``AGE_LIMIT``, 1 to 7. A write of limit 0 is stored as 1. Reset value 0x00000300 (off, limit 3)
   * - 0x01C
     - ``AGE_PERIOD``
     - RW
     - Cycles between aging steps, 16 to 2^32 - 1. A write below 16 is stored as 16. Reset value 65,536
   * - 0x020
     - ``OCCUPANCY``
     - RO
     - [13:0] valid slots
   * - 0x024
     - ``EVICT``
     - RO, read pops
     - [31] report valid, [18:16] table ID, [15:0] flow ID of the oldest eviction report, which the read removes. Zero when the queue is empty
   * - 0x028
     - ``EVICT_LEVEL``
     - RO
     - [4:0] reports in the eviction queue, 0 to 16
   * - 0x02C
     - ``SCRUB_POS``
     - RO
     - Position of the first slot scrubbed by the last read-modify-write that scrubbed, in the position format, with [15] set once any slot has been scrubbed since reset
   * - 0x030
     - ``RESULT_POS``
     - RO
     - Position returned by the last command, in the position format, with [15] set when the last command returned one (inserted, updated, deleted, found). It reads zero when the last command returned no position
   * - 0x040
     - ``LOOKUPS``
     - RO
     - Counter
   * - 0x044
     - ``HITS``
     - RO
     - Counter
   * - 0x048
     - ``PARITY_ERRORS``
     - RO
     - Counter
   * - 0x04C
     - ``INSERTIONS``
     - RO
     - Counter
   * - 0x050
     - ``FAILED_INSERTIONS``
     - RO
     - Counter
   * - 0x054
     - ``DELETIONS``
     - RO
     - Counter
   * - 0x058
     - ``EVICTIONS``
     - RO
     - Counter
   * - 0x05C
     - ``SCRUBS``
     - RO
     - Counter
   * - 0x080 to 0x09C
     - ``TABLE0`` to ``TABLE7``
     - RW
     - Settings of table T at 0x080 + 4T: [0] key type (0 IPv4, 1 IPv6), [31:16] default action. Reset value 0
   * - 0x100 to 0x124
     - ``STAGE_KEY0`` to ``STAGE_KEY9``
     - RW
     - Key operand. ``STAGE_KEYn`` holds key bits 32n + 31 to 32n, and ``STAGE_KEY9`` holds bits 295:288 in its bits 7:0
   * - 0x128
     - ``STAGE_TABLE``
     - RW
     - [2:0] table operand, [8] static operand
   * - 0x12C
     - ``STAGE_FLOW``
     - RW
     - [15:0] flow ID operand, [31:16] action operand
   * - 0x130
     - ``STAGE_POS``
     - RW
     - Position operand, in the position format
   * - 0x140 to 0x164
     - ``READ_KEY0`` to ``READ_KEY9``
     - RO
     - Key of the slot returned by the last ``SEARCH`` or ``READ``, in the layout of ``STAGE_KEYn``
   * - 0x168
     - ``READ_META``
     - RO
     - Of the same slot: [2:0] table ID, [3] static, [6:4] age, [7] age parity, [10:8] valid copies, [11] valid by majority, [12] clean (valid and every parity bit correct), [26:16] body parity
   * - 0x16C
     - ``READ_FLOW``
     - RO
     - Of the same slot: [15:0] flow ID, [31:16] action

A position is written and read in one format: [1:0] slot, [8] way, [31:16] bucket. The staging registers are not changed by commands, so a command can be repeated with one write. The staging registers, the read-back registers and ``RESULT_POS`` are reset to zero.

``SEARCH`` with outcome found and ``READ`` load the read-back registers with the slot as it was read. The key is returned as stored, that is masked. Other commands leave the read-back registers unchanged.

Meetings
--------

When requests meet on one address or resource, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Meeting
     - Outcome
   * - A lookup and a command's write to one of its buckets
     - The lookup's read comes before the read of the read-modify-write or after its write, and the lookup returns what it read. During a move the lookup hits the flow in its old slot, its new slot or both
   * - A lookup of a flow that an ``INSERT``, ``DELETE``, ``INVALIDATE`` or flush changes, between the ``COMMAND`` write and its response
     - The old or the new flow, the order being free. Lookups of flows that the command does not change see them unchanged, moved flows included, and never miss
   * - A refresh and a move of the same flow
     - The refresh names the old position. If the move has already written that slot, the refresh clears the age of the flow now there. The moved flow itself has age 0
   * - An aging step and a hit on a slot of its buckets
     - A hit on a slot with a non-zero age whose read came before the step's read counts for that step, and the slot gets age 0. A hit on a slot of age zero does not count. A hit whose read comes after the step's write posts its refresh against the new age
   * - A read of ``EVICT`` and a step that pushes reports
     - Both take place, and no report is lost or returned twice
   * - A write and a read accepted in the same cycle on the host port
     - Both are carried out. A read of a register that the write changes returns the old or the new value, the order being free
   * - A key during the init sweep
     - Not accepted: ``key_ready_o`` stays low until the sweep ends
   * - A ``COMMAND`` write during the init sweep
     - Accepted, and held. The command starts after the sweep, and its write response follows its completion
   * - A ``TABLE`` write with flows installed, or with keys in flight
     - Applies to keys and commands from the write response on, and possibly to keys in flight. Stored flows are not changed (see Keys and tables)
   * - An ``AGE_CTRL`` or ``AGE_PERIOD`` write with flows installed
     - A limit applies to the steps taken after the write, and a period to the wait in progress. Stored ages are kept, so a lower limit evicts flows whose age has reached it at their next step
   * - A reset in the middle of a command
     - The command is dropped without a response, and the table is emptied by the init sweep

Reset
-----

While ``rst_ni`` is low, no transfer is accepted on any port: ``key_ready_o``, ``s_axi_awready_o``, ``s_axi_wready_o`` and ``s_axi_arready_o`` are low, and ``res_valid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o`` are low. Every lookup in flight is dropped without a result, and a host access in progress is dropped without a response.

After reset the block writes every bucket word of both ways empty, one index per cycle for both ways at once, which takes B cycles. Counting the first cycle after reset as cycle 0, ``key_ready_o`` first rises in cycle B + 1. During this init sweep ``key_ready_o`` is low and a command written to ``COMMAND`` is held until the sweep ends. Register reads and writes other than ``COMMAND`` are accepted from the first cycle after reset. So every reset empties the table. The counters, ``OCCUPANCY``, the eviction queue and the refreshes are cleared, the aging scan restarts at bucket index 0, the settings take their reset values and aging is off. The flow memory holds no state that survives a reset.
