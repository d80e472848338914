Kerry-ACL LPM engine interface specification
============================================

The LPM engine returns, for a 128-bit IPv6 destination address and a table ID, the next hop of the longest stored prefix of that table that covers the address. It holds up to eight tables, one per VRF, in one shared node memory. You load the tables through an AXI4-Lite port, send keys on a valid/ready key bus, and collect results, in key order, on a valid/ready result bus. This document gives everything that can be seen at those ports. It is the reference for software and for the testbench.

The search is algorithmic. The prefixes of a table cut the address space into intervals, and each table is a B+tree of the interval boundaries with a fan-out of eight. A lookup reads one node per tree level, so its cost depends on the depth of its table and not on the prefix lengths present. IPv4 routes can be held as IPv4-mapped IPv6 prefixes. The engine has no IPv4 mode.

Ports
-----

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni``, asserted asynchronously and deasserted synchronously to ``clk_i``. Every other port is synchronous to the rising edge of ``clk_i``.

.. list-table:: Key bus
   :header-rows: 1
   :widths: 20 10 10 60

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
   * - ``key_addr_i``
     - in
     - 128
     - Destination address, bit 127 the most significant

.. list-table:: Result bus
   :header-rows: 1
   :widths: 20 10 10 60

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
     - A prefix covers the address and no error occurred
   * - ``res_next_hop_o``
     - out
     - 16
     - Next hop of the longest covering prefix, or the table's default next hop
   * - ``res_error_o``
     - out
     - 2
     - Bit 0 parity error, bit 1 format error

The host port has the signals of the classifier's host port (Kerry-ACL interface specification, section Ports) with a 12-bit byte address and 32-bit data: ``s_axi_awvalid_i``, ``s_axi_awready_o``, ``s_axi_awaddr_i``, ``s_axi_awprot_i``, ``s_axi_wvalid_i``, ``s_axi_wready_o``, ``s_axi_wdata_i``, ``s_axi_wstrb_i``, ``s_axi_bvalid_o``, ``s_axi_bready_i``, ``s_axi_bresp_o``, ``s_axi_arvalid_i``, ``s_axi_arready_o``, ``s_axi_araddr_i``, ``s_axi_arprot_i``, ``s_axi_rvalid_o``, ``s_axi_rready_i``, ``s_axi_rdata_o`` and ``s_axi_rresp_o``. The protection inputs are ignored, every write updates all 32 bits whatever its strobes, and a response is OKAY (0) or SLVERR (2).

The top level ``kac_lpm_top`` has one parameter, ``NodeWords``, the number of words of node memory. It is 2,048 in the product and in the layout build, and some tests use 512. The ``PARAMS`` register reports it.

Bus rules
~~~~~~~~~

The key bus and the result bus follow the usual valid/ready rules. A transfer takes place in a cycle where valid and ready are both high. Once valid is asserted, it stays asserted and the payload stays stable until the transfer. Ready may depend on valid. ``key_ready_o`` is high only when the block has a free lookup context, and never while ``rst_ni`` is low. The block has eight lookup contexts.

Results leave in the order in which their keys were accepted, one result for every accepted key. The receiver may hold ``res_ready_i`` low for any number of cycles. The block then stops accepting keys once its eight contexts are taken, and resumes without loss when results are taken. Lookups that are already accepted finish their node reads while the result bus is stalled.

The host port accepts one write and one read at a time. A write is accepted when both its address and its data are present, in the same cycle for both channels. Its response is given after the write has taken full effect, including the RAM write of a commit. A read is answered in a later cycle. A read and a write may be accepted in the same cycle, and a read of a register in the cycle its write takes effect returns the old or the new value, the order being free.

Tables and results
------------------

A table holds prefixes, each a 128-bit value P, a length L from 0 to 128 and a 16-bit next hop. No two prefixes of one table have the same value and length. Bits of P below the top L bits must be zero. A prefix covers the addresses lo to hi, where lo is P and hi is P with the low 128 - L bits set. The /0 prefix covers every address.

The result for address A in table T is the prefix of T with the largest L that covers A. Its next hop is returned with ``res_hit_o`` set and ``res_error_o`` zero. When no prefix covers A, ``res_hit_o`` is low and ``res_next_hop_o`` carries the table's default next hop from its root register. The root register used for a key is the one in force in the cycle the key is accepted.

Intervals
~~~~~~~~~

Every prefix contributes the endpoint lo, and the endpoint hi + 1 unless hi is the all-ones address. The endpoints of a table, with address 0, cut the address space into intervals, each running from one endpoint up to, not including, the next. Every address of an interval has the same result, so a table is stored as the sorted list of interval starts and one result per interval. Neighbouring intervals with the same result may be merged, and the table builder merges them.

Search tree
~~~~~~~~~~~

Each table is a tree of depth D from 1 to 7 whose nodes are words of the node memory. A node holds a kind (internal or leaf), a key count n from 0 to 7, and keys K0 to K(n-1). An internal node also holds eight child pointers and a leaf holds eight results. Keys, children and results at index n and above are unused and are ignored.

At every node the branch b is the number of used keys that are not greater than the address, that is the count of i < n with Ki <= A as unsigned 128-bit numbers. An internal node passes the lookup to child b. A leaf returns result b, which is a hit flag and a next hop. A result with its hit flag clear is a miss, and the table's default next hop is returned in place of the stored next hop.

A lookup of a table with depth D reads exactly D nodes, starting at the root pointer, and the node at level D - 1 must be a leaf. Each read follows from the previous one, so the lookup sees one root-to-leaf path.

The tree is correct when every address reaches the result of its interval. For the usual B+tree with keys in ascending order, child i of an internal node covers the addresses from key i - 1 (or the node's own lower bound, for i = 0) up to, not including, key i, and result i of a leaf belongs to the interval that contains key i - 1 (or the leaf's lower bound, for i = 0). The engine does not check the order of keys. It applies the branch rule as stated, so a node with keys out of order is followed without an error and gives whatever result the rule selects.

Node word
~~~~~~~~~

A node word has 1,044 bits.

.. list-table:: Node word
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 1043:1036
     - Parity, bit 1036 + s for slice s
   * - 1035
     - Kind, 0 internal, 1 leaf
   * - 1034:1032
     - Key count n
   * - 1031:896
     - Slots 0 to 7, slot i in bits 896 + 17i + 16 to 896 + 17i
   * - 895:0
     - Keys 0 to 6, key i in bits 128i + 127 to 128i

In a leaf, slot i is result i: bit 16 of the slot is the hit flag and bits 15:0 the next hop. In an internal node, bits 10:0 of slot i are the pointer of child i and bits 16:11 are ignored.

Parity covers the word in eight slices. Slice s, for s from 0 to 6, is key s (bits 128s + 127 to 128s). Slice 7 is bits 1035:896 (the kind, the count and the slots). Parity bit s is set so that the exclusive OR of slice s and parity bit s is zero. Every bit of the word lies in exactly one slice, unused keys and slots included, so any single flipped bit is detected.

Root registers
~~~~~~~~~~~~~~

Each table has a 32-bit root register.

.. list-table:: Root register
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 31
     - Reserved, reads zero
   * - 30:28
     - Depth D, 0 for an empty table, else 1 to 7
   * - 27
     - Reserved, reads zero
   * - 26:16
     - Root pointer, the word of the root node
   * - 15:0
     - Default next hop

A lookup of a table with depth 0 reads no node and returns a miss with the default next hop and no error flag.

Errors
~~~~~~

Every node read is checked before it is used. A lookup stops at its first error, so at most one error bit is set.

.. list-table:: Error results
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Result
   * - A node read fails its parity check in any slice
     - ``res_hit_o`` low, default next hop, ``res_error_o[0]`` set, no further read
   * - Format error: a node at level D - 1 that is not a leaf, or a node above level D - 1 that is not an internal node
     - ``res_hit_o`` low, default next hop, ``res_error_o[1]`` set, no further read
   * - Format error: an internal node above level D - 1 whose selected child pointer is not below ``NodeWords``
     - As above
   * - Access to an unmapped host address
     - SLVERR, no effect, read data zero
   * - ``COMMIT`` with a node address not below ``NodeWords``
     - SLVERR, nothing written, commit epoch unchanged
   * - Root register write with a root pointer not below ``NodeWords``
     - SLVERR, nothing written, commit epoch unchanged

A node that fails parity is not checked for format, so the parity error wins on the same node. The pointer check can fail only when ``NodeWords`` is below 2,048, because a pointer has 11 bits. Only the child pointer that the branch selects is checked.

Registers
---------

Addresses are byte addresses. Every register is 32 bits wide, and bits not listed read as zero and are ignored on write. An address not in the table below, or not a multiple of four, is unmapped.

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
     - 0x4B4C504D
   * - 0x004
     - ``VERSION``
     - RO
     - [31:16] major version, [15:0] minor version, as in the classifier. The engine first appeared in release 1.1, which read 0x00010001. This release is 1.2 and reads 0x00010002
   * - 0x008
     - ``PARAMS``
     - RO
     - [15:0] node words, [23:16] lookup contexts (8), [31:24] tables (8)
   * - 0x010
     - ``COMMIT_EPOCH``
     - RO
     - [15:0] commit epoch
   * - 0x014
     - ``DRAIN_EPOCH``
     - RO
     - [15:0] drain epoch
   * - 0x020
     - ``LOOKUPS``
     - RO
     - Results returned
   * - 0x024
     - ``HITS``
     - RO
     - Results returned with ``res_hit_o`` set
   * - 0x028
     - ``PARITY_ERRORS``
     - RO
     - Results returned with the parity-error flag
   * - 0x02C
     - ``FORMAT_ERRORS``
     - RO
     - Results returned with the format-error flag
   * - 0x040 to 0x05C
     - ``ROOT0`` to ``ROOT7``
     - RW
     - Root register of table T at 0x040 + 4T
   * - 0x060
     - ``COMMIT``
     - WO
     - [10:0] node address. Reads return zero
   * - 0x100 to 0x180
     - ``STAGE0`` to ``STAGE32``
     - RW
     - Staging words, ``STAGEn`` holds bits 32n + 31 to 32n of a node word. ``STAGE32`` holds bits 1043:1024 in its bits 19:0

Writes to read-only registers have no effect and are answered OKAY. A read of ``COMMIT`` is answered OKAY with zero.

Counters count results as they leave on the result bus, wrap at 2^32 and are cleared only by reset. A counter read includes every result that left before the read address was accepted. A result that leaves in the cycle of the read may or may not be included. Results that leave after that cycle are not included.

Commits
~~~~~~~

Write the node word into the staging registers, then write ``COMMIT`` with the node address. The commit writes the whole staged word, parity included, as it stands, and the engine does not compute or check parity on the way in. The RAM write takes place in the cycle after the ``COMMIT`` write is accepted, and the write response follows it. The staging registers keep their contents after a commit, so you only rewrite the parts that change.

Epochs
~~~~~~

The commit epoch is a 16-bit counter that advances by one with every accepted commit and every accepted root register write, including writes that change nothing. Staging writes and writes answered SLVERR do not advance it. Each accepted key records the commit epoch current in its acceptance cycle. A key accepted in the cycle where the epoch advances records the old value.

The drain epoch is the epoch recorded by the oldest key that has not finished its node reads, or the commit epoch when every accepted key has finished them. A key that has finished its reads and waits for the result bus no longer holds the drain epoch back, so you can complete an update while the result bus is stalled.

Both epochs wrap from 65,535 to 0, so compare them modulo 2^16. Epoch A has reached epoch B when (A - B) mod 2^16 is below 2^15. The comparison is exact only while fewer than 2^15 commits and root writes are outstanding between the drain epoch and the commit epoch. A lookup holds the drain epoch back only while it reads nodes, which takes at most 106 cycles, so the limit is reached only by a host that makes 32,768 epoch steps within that time, which the host port cannot do.

Updates
-------

Lookups continue while you change a table, and each lookup returns the result of the table either as it was before or as it is after one publishing write. To keep that true, change a table only as follows.

1. Write every new node into a free word, a word that no lookup can reach.
2. Publish with exactly one write: a root register write, or a commit that rewrites one live node. The rewritten node may differ from the old one in any field.
3. Read ``COMMIT_EPOCH`` after the publish's write response, as E.
4. Wait until ``DRAIN_EPOCH`` has reached E. Every lookup that could have read an old word has then finished its reads.
5. Reclaim the words that are no longer reachable.

Each lookup reads one root-to-leaf path, and the node it reads at each level was reached from the node it read at the level above. A lookup that reads a published node before the publish sees the old subtree, and one that reads it after sees the new subtree, whose words were all written before the publish. So each result equals that of the old or the new table. A large change can be published one subtree at a time, each publish followed by its own drain, and every result equals that of the table between two publishes.

Do not publish again into a subtree before step 4 has completed for the previous publish that freed words in it, and do not reuse a word before the drain that freed it.

When requests meet, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Meeting
     - Outcome
   * - A commit and a lookup read of the same node word
     - The node memory takes one access a cycle, and the commit goes first. A read granted before the commit's RAM cycle returns the old word and a read granted after it returns the new word. No read returns a mix
   * - A root register write and a key of that table accepted in the same cycle
     - The key uses the old root register and records the old commit epoch
   * - A commit and a key accepted in the cycle of its RAM write
     - The key records the old commit epoch, and its reads, which all come later, return the new word
   * - A write and a read accepted in the same cycle on the host port
     - Both are carried out. A read of a register that the write changes returns the old or the new value, and the order is free
   * - A counter read in a cycle where a result leaves
     - The result may or may not be counted, and the order is free
   * - A drain epoch read in the cycle a lookup finishes its reads
     - The read returns the value before or after the finish

Reset
-----

While ``rst_ni`` is low, no transfer is accepted on any port: ``key_ready_o``, ``s_axi_awready_o``, ``s_axi_wready_o`` and ``s_axi_arready_o`` are low, and ``res_valid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o`` are low. Every lookup in flight is dropped without a result, and a host access in progress is dropped without a response.

After reset, every root register has depth 0, root pointer 0 and default next hop 0, so a key returns a miss with next hop 0 and reads no RAM. The counters and both epochs are zero. The staging registers are not reset. They keep their contents across a reset and are undefined after power-up until written.

The node memory is not reset and keeps its contents across a reset, with one exception. A commit whose write response had not been given when reset came may leave its addressed word undefined, because the reset can cut the RAM write. Write ``COMMIT`` again after reset, which writes the staged word again. A reset never writes a word other than the one addressed by the commit that it cuts. A key or a host access in the first cycle after reset is accepted normally.
