Kerry-ACL interface specification
=================================

Kerry-ACL classifies five-tuple keys against up to eight rule tables and returns, for each key, the highest-priority rule of the key's table that matches it. You load the tables through an AXI4-Lite port, send keys on a valid/ready key bus, and collect results, in key order, on a valid/ready result bus. This document gives everything that can be seen at those ports. It is the reference for software and for the testbench.

The search is algorithmic. Every distinct source prefix of a table is entered in an all-length Bloom filter. A positive filter probe leads, through a root table, to a rule-priority trie built on destination prefixes. Each trie node holds a complete rule, so a wrong turn of the filter costs node reads but never a wrong result.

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
   * - ``key_i``
     - in
     - 296
     - Key, laid out as in the key format table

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
     - A rule matched and no error occurred
   * - ``res_rule_o``
     - out
     - 12
     - Rule ID of the best match, zero when ``res_hit_o`` is low
   * - ``res_action_o``
     - out
     - 16
     - Action of the best match, or the table's default action
   * - ``res_error_o``
     - out
     - 2
     - Bit 0 bound overrun, bit 1 parity error

.. list-table:: Host port (AXI4-Lite slave)
   :header-rows: 1
   :widths: 30 10 10 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axi_awaddr_i``
     - in
     - 12
     - Write byte address
   * - ``s_axi_awprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axi_wdata_i``
     - in
     - 32
     - Write data
   * - ``s_axi_wstrb_i``
     - in
     - 4
     - Ignored, every write updates all 32 bits
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axi_bresp_o``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axi_araddr_i``
     - in
     - 12
     - Read byte address
   * - ``s_axi_arprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axi_rdata_o``
     - out
     - 32
     - Read data
   * - ``s_axi_rresp_o``
     - out
     - 2
     - OKAY (0) or SLVERR (2)

The top level has one parameter, ``NodeWords``, the number of words in each node bank. It is 2,096 in the product and may be reduced for layout trials. The ``PARAMS`` register reports it.

Bus rules
~~~~~~~~~

The key bus and the result bus follow the usual valid/ready rules. A transfer takes place in a cycle where valid and ready are both high. Once valid is asserted, it stays asserted and the payload stays stable until the transfer. Ready may depend on valid. ``key_ready_o`` is high only when the block has a free lookup context and a free result slot, and never while ``rst_ni`` is low.

Results leave in the order in which their keys were accepted, one result for every accepted key. The receiver may hold ``res_ready_i`` low for any number of cycles. The block then stops accepting keys once its 32 result slots are taken, and resumes without loss when results are taken.

The host port accepts one write and one read at a time. A write is accepted when both its address and its data are present, in the same cycle for both channels, and its response is given after the write has taken full effect, including the RAM write of a commit. A read is answered in a later cycle. A read and a write may be in progress together. A read of a register in the cycle its write takes effect returns the old or the new value, and the order is free.

Key format
----------

.. list-table::
   :header-rows: 1

   * - Bits of ``key_i``
     - Field
   * - 295:168
     - Source address
   * - 167:40
     - Destination address
   * - 39:24
     - Source port
   * - 23:8
     - Destination port
   * - 7:0
     - Protocol

An IPv4 key carries each address in the low 32 bits of its field, and the upper 96 bits are ignored. Whether a key is IPv4 or IPv6 is set by its table's key type, not by the key.

Rules and results
-----------------

A rule has a source prefix and length, a destination prefix and length, a source port range and a destination port range (low and high, inclusive), a protocol with a wildcard flag, a table ID, a 12-bit rule ID and a 16-bit action. Rule IDs are shared by all tables and a lower ID is a higher priority, so two rules never have the same ID. Lengths run from 0 to 32 for IPv4 and 0 to 128 for IPv6, where length 0 is a wildcard.

A rule matches a key of table T when all of the following hold:

* the rule's table ID is T,
* the top *source length* bits of the key's source address equal those of the rule's source prefix,
* the top *destination length* bits of the key's destination address equal those of the rule's destination prefix,
* the source port lies in the rule's source range and the destination port in its destination range,
* the rule's protocol wildcard flag is set, or its protocol equals the key's.

The result of a lookup is the matching rule of the table with the lowest ID. Its ID and action are returned with ``res_hit_o`` set. When no rule matches, ``res_hit_o`` is low, ``res_rule_o`` is zero and ``res_action_o`` carries the table's default action. The key type, node-read bound and default action used for a key are those of its table in the cycle the key is accepted.

.. list-table:: Error results
   :header-rows: 1

   * - Case
     - Result
   * - The lookup needs more node reads than its bound
     - ``res_hit_o`` low, default action, rule zero, ``res_error_o[0]`` set
   * - A node word of the lookup, or either word of an IPv6 node, fails its parity check
     - ``res_hit_o`` low, default action, rule zero, ``res_error_o[1]`` set
   * - A root entry read for the lookup fails its parity check
     - ``res_hit_o`` low, default action, rule zero, ``res_error_o[1]`` set
   * - Access to an unmapped host address
     - SLVERR, no effect, read data zero
   * - Commit to an index outside the target RAM
     - SLVERR, nothing written, commit epoch unchanged

A lookup stops at its first error, so at most one error bit is set. The first error is taken in the search order below, so a bound overrun or node parity error in a trie of a longer source length wins over a root-entry parity error found for a shorter one. The Bloom filter words carry no parity. A flipped filter bit can make the filter miss a source prefix that uses it, and the lookup then misses the rules of that prefix without an error flag.

Tables in memory
----------------

Three RAMs hold the tables: the Bloom filter (256 words of 32 bits), the root table (4,096 entries of 28 bits) and two node banks (``NodeWords`` words of 224 bits each). You write them one word at a time through the staging registers and the ``COMMIT`` register.

Hash
~~~~

For a source length L of a table with ID T, the hash message is the byte T, then the key's source address with every bit below the top L bits cleared (4 bytes for IPv4, 16 bytes for IPv6, most significant byte first), then the byte L. The hash C is the CRC-32 of that message as zlib's ``crc32`` computes it (reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF). The two indices are k1 = C[11:0] and k2 = C[31:20].

As an example, the IPv4 message for table 0, address 0xC0A80000 and L = 16 is the bytes 00 C0 A8 00 00 10.

Bloom filter
~~~~~~~~~~~~

The filter has 8,192 bits in 256 words of 32 bits. The lower half (words 0 to 127) is indexed by k1 and the upper half (words 128 to 255) by k2. Index k selects bit k[4:0] of word k[11:5] in its half, so k1 selects bit k1[4:0] of word k1[11:5] and k2 selects bit k2[4:0] of word 128 + k2[11:5]. A probe is positive when both bits are set. To enter a source prefix, you set both of its bits.

Root table
~~~~~~~~~~

The root table has one entry for every k1 value. An entry names the trie searched after a positive probe with that k1.

.. list-table:: Root entry
   :header-rows: 1

   * - Bits
     - Field
   * - 27
     - Parity
   * - 26
     - Valid
   * - 25
     - Key type of the trie (0 IPv4, 1 IPv6)
   * - 24:12
     - Root node pointer
   * - 11:0
     - Threshold, the lowest rule ID in the trie

The parity bit is set so that the exclusive OR of all 28 bits is zero. Every entry read is checked, valid or not.

Node words
~~~~~~~~~~

A node pointer has 13 bits. Bit 12 selects the bank and bits 11:0 the word. A pointer whose bits 11:0 are all ones (0xFFF) is null. Write null pointers as 0x1FFF.

An IPv4 node is one word in either bank. An IPv6 node is the two words at the same index in bank 0 and bank 1, and its pointers name it with bit 12 clear (bit 12 of an IPv6 pointer is ignored). Each word carries a parity bit, set so that the exclusive OR of all 224 bits of that word is zero.

.. list-table:: IPv4 word and IPv6 bank-0 word
   :header-rows: 1

   * - Bits
     - Field
   * - 223
     - Parity
   * - 222:210
     - Next pointer (same-node list)
   * - 209:197
     - Right child pointer (destination bit 1)
   * - 196:184
     - Left child pointer (destination bit 0)
   * - 183
     - Priority-rule flag
   * - 182:171
     - Rule ID
   * - 170:155
     - Action
   * - 154:152
     - Table ID
   * - 151
     - Protocol wildcard
   * - 150:143
     - Protocol
   * - 142:127
     - Destination port high
   * - 126:111
     - Destination port low
   * - 110:95
     - Source port high
   * - 94:79
     - Source port low
   * - 78:76
     - IPv4: zero. IPv6: bits 78:49 are zero
   * - 75:44
     - IPv4: source prefix. IPv6: bits 48:0 hold destination prefix bits 48:0
   * - 43:38
     - IPv4: source length
   * - 37:6
     - IPv4: destination prefix
   * - 5:0
     - IPv4: destination length

.. list-table:: IPv6 bank-1 word
   :header-rows: 1

   * - Bits
     - Field
   * - 223
     - Parity
   * - 222:215
     - Source length
   * - 214:207
     - Destination length
   * - 206:79
     - Source prefix
   * - 78:0
     - Destination prefix bits 127:49

Prefix bits below the prefix length are ignored by the match. The table builder clears them. Every pointer that is not null must name a word below ``NodeWords``, and a lookup that follows any other pointer returns an undefined result.

Tries
~~~~~

A trie holds rules of one key type whose source prefixes hash to one k1, and possibly rules of several tables of that type, because the match compares the table ID. It is a binary trie on the destination address. The root is at depth 0, and the child of a node at depth d is chosen by destination bit W-1-d, where W is 32 for IPv4 and 128 for IPv6 and bit W-1 is the most significant bit of the address. The left child is taken for a zero bit.

Every node holds either a list of ordinary rules or one priority rule. Ordinary rules have a destination prefix of exactly the node's depth and path. They are chained by the next pointer in ascending rule ID, and only the first word of the list (the head) carries the node's child pointers. A priority rule is the lowest-ID rule of the node's subtree, moved up into a node that would otherwise be empty. It sits alone, with the priority flag set and a null next pointer. Every word after the head must have the priority flag clear, or the result of a lookup that reads it is undefined. A node at depth W has no children.

Each table also has a wildcard trie, named by its ``WILDCARD`` register. It holds the table's rules of source length 0 and any rule that could not be placed in the trie of its k1, for example because that k1's trie already holds the other key type.

Search order
~~~~~~~~~~~~

The following procedure defines the lookup result and the number of node reads, which is what the bound limits. The hardware runs many lookups in parallel but follows this order within each one.

.. code-block:: text

   best = none; reads = 0; visited = {}
   for L = W down to 1, where bit L of the table's length vector is set:
       if the probe of L is negative: next L
       if k1 is in visited: next L
       if visited holds fewer than 16 values: add k1 to visited
       entry = root[k1]
       if entry fails parity: stop with the parity error
       if entry is not valid or its key type differs from the table's: next L
       if best exists and entry.threshold >= best: next L
       search(entry.pointer)
   wild = the table's WILDCARD register, read after every trie above has started
   if wild.valid and wild.key_type equals the table's key type
      and (best is none or wild.threshold < best):
       search(wild.pointer)

   search(pointer):
       depth = 0
       while pointer is not null:
           head = read(pointer)
           if head is a priority rule:
               stop = head matches, or best exists and head.ID >= best
               update best with head
               if stop: return
           else:
               word = head
               loop:
                   stop = word matches, or best exists and word.ID >= best,
                          or word.next is null
                   update best with word
                   if stop: leave the loop
                   word = read(word.next)
           if depth = W: return
           pointer = head.right if destination bit W-1-depth is 1, else head.left
           depth += 1

   read(pointer):
       if reads is not below the bound: stop with the bound overrun
       reads += 1, counting an IPv6 pair once
       if the word, or either word of an IPv6 pair, fails parity: stop with the parity error

   update best with word: if the word matches the key and (best is none or
       word ID < best), best = the word

Once the visited set holds 16 values, further k1 values are not recorded, so a trie reached through such a k1 may be searched more than once. That costs node reads and never changes a match result. A trie whose threshold is not below the best match found so far is skipped without a read.

Registers
---------

Addresses are byte addresses. Every register is 32 bits wide, and bits not listed read as zero and are ignored on write. An address not in the tables below, or not a multiple of four, is unmapped.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4B414331
   * - 0x004
     - ``VERSION``
     - RO
     - [31:16] major version, [15:0] minor version. Release 1.0 read 0x00010000 and release 1.1 read 0x00010001. This release is 1.2 and reads 0x00010002
   * - 0x008
     - ``PARAMS``
     - RO
     - [15:0] node words per bank, [23:16] lookup contexts (16), [31:24] result slots (32)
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
     - ``OVERRUNS``
     - RO
     - Results returned with the bound-overrun flag
   * - 0x02C
     - ``PARITY_ERRORS``
     - RO
     - Results returned with the parity-error flag
   * - 0x040 to 0x058
     - ``STAGE0`` to ``STAGE6``
     - RW
     - Staging words, ``STAGEn`` holds bits 32n+31 to 32n of a node word
   * - 0x060
     - ``COMMIT``
     - WO
     - [17:16] target, [11:0] index. Reads return zero

Writes to read-only registers have no effect and are answered OKAY.

.. list-table:: Table registers, at 0x100 + 0x40 x T for table T
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x00
     - ``KEY_TYPE``
     - RW
     - [0] key type, 0 IPv4 (W = 32) or 1 IPv6 (W = 128)
   * - 0x04
     - ``BOUND``
     - RW
     - [12:0] node-read bound
   * - 0x08
     - ``DEFAULT_ACTION``
     - RW
     - [15:0] action returned on a miss or an error
   * - 0x0C
     - ``WILDCARD``
     - RW
     - [31] valid, [25] key type, [24:12] root pointer, [11:0] threshold
   * - 0x10 to 0x20
     - ``LENGTH0`` to ``LENGTH4``
     - RW
     - Length vector, bit L in bit L mod 32 of ``LENGTH`` L/32

Bit 0 of the length vector is the valid bit of the wildcard trie. It reads as ``WILDCARD`` bit 31, and writes to it through ``LENGTH0`` are ignored. An IPv4 table uses lengths 1 to 32 only. The bits above 32 are stored and read back as written, but they are ignored while the key type is IPv4.

Counters count results as they leave on the result bus, wrap at 2^32 and are cleared only by reset. A counter read includes every result that left before the read address was accepted. A result that leaves in the cycle of the read may or may not be included. Results that leave after that cycle are not included.

Commits
~~~~~~~

Write the word into the staging registers, then write ``COMMIT`` with its target and index. The write response follows the RAM write.

.. list-table:: Commit targets
   :header-rows: 1

   * - Target
     - RAM
     - Valid index
     - Staged bits used
   * - 0
     - Node bank 0
     - 0 to ``NodeWords`` - 1
     - ``STAGE0`` to ``STAGE6``
   * - 1
     - Node bank 1
     - 0 to ``NodeWords`` - 1
     - ``STAGE0`` to ``STAGE6``
   * - 2
     - Root table
     - 0 to 4,095
     - ``STAGE0`` bits 27:0
   * - 3
     - Bloom filter
     - 0 to 255
     - ``STAGE0``

A commit outside the valid index range is answered SLVERR and writes nothing. The staging registers keep their contents after a commit, so you only rewrite the words that change.

Epochs
~~~~~~

The commit epoch is a 16-bit counter that advances by one with every accepted commit and every write to a table register, including writes that change nothing. Staging writes do not advance it. Each accepted key records the commit epoch current in its acceptance cycle. A key accepted in the cycle where the epoch advances records the old value.

The drain epoch is the epoch recorded by the oldest key whose result has not yet left the block, or the commit epoch when no result is outstanding.

Both epochs wrap from 65,535 to 0, so compare them modulo 2^16. Epoch A has reached epoch B when (A - B) mod 2^16 is below 2^15. The comparison is exact only while the commit epoch is less than 2^15 steps ahead of the drain epoch, and a lookup whose result is held on the result bus holds the drain epoch back for as long as it waits. Before you make n further commits or table-register writes, check that (``COMMIT_EPOCH`` - ``DRAIN_EPOCH``) mod 2^16 + n is below 2^15, and wait for results to leave if it is not. Otherwise a drain epoch that is still short of the epoch E of an update (step 4 below) can read as having reached it, and words that lookups still use would be reclaimed. Step 5 must also read the drain epoch before 2^15 further epoch steps have been made after E, because a drain epoch that is 2^15 or more steps past E reads as not yet reached.

Updates
-------

Lookups continue while you change a table, and each lookup returns the result of the table either as it was before or as it is after one publishing write. To keep that true, change a table only as follows.

1. Write the new or copied nodes into free words, so that no lookup can reach them yet.
2. Set the filter bits of any new source prefix, and the length-vector bit of any new source length.
3. Publish with exactly one write: a root-entry commit, a node commit that changes one pointer of a reachable word, or a ``WILDCARD`` write.
4. Read ``COMMIT_EPOCH`` after the publish's write response, as E.
5. Wait until ``DRAIN_EPOCH`` has reached E. Every lookup that could have seen the old table has then returned.
6. Reclaim the words that are no longer reachable, and clear filter bits and length bits that no live source prefix uses any more.

Do not publish again before step 5 has completed for the previous publish. A lookup that saw two publishes could combine tries of three table versions and return a result that none of them gives. An update may copy at most the spare words of each bank, which is 48 per bank at full size, before the drain that frees the old words.

When requests meet, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Meeting
     - Outcome
   * - A commit and a lookup read on the same RAM word in one cycle
     - The commit is written first and the read is retried, so it returns the new word
   * - A commit while lookups are in flight
     - Each lookup reads the word either before or after the commit. With the update steps above, each result equals that of the old or the new table
   * - A write to ``KEY_TYPE``, ``BOUND`` or ``DEFAULT_ACTION`` while keys of that table are in flight
     - Keys accepted up to the write's acceptance cycle use the old value. Keys accepted after it and before its response use the old or the new value, and the order is free. Keys accepted after the response use the new value. In-flight lookups keep the value they latched
   * - A length-vector write while keys of that table are in flight
     - The vector is read when the lookup starts hashing, at or after its acceptance, so a lookup in flight may use either value. The update steps keep either value correct
   * - A ``WILDCARD`` write while keys of that table are in flight
     - The register is read when the lookup's front end is done and every other trie of the lookup has started, so a lookup in flight may use either value. A wildcard trie whose key type differs from the lookup's is never searched
   * - A ``KEY_TYPE`` change of a table with keys in flight
     - A lookup never decodes a trie of the other key type, because root entries and the wildcard register carry the key type. Stop keys of the table and wait for the drain before you change its key type, or the in-flight lookups may miss
   * - A key accepted in the cycle the commit epoch advances
     - The key records the old epoch
   * - A counter read in a cycle where a result leaves
     - The result may or may not be counted, and the order is free

Reset
-----

While ``rst_ni`` is low, no transfer is accepted on any port: ``key_ready_o``, ``s_axi_awready_o``, ``s_axi_wready_o`` and ``s_axi_arready_o`` are low, and ``res_valid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o`` are low. Every lookup in flight is dropped without a result, and a host access in progress is dropped without a response.

After reset, the settings of every table are an IPv4 key type, an empty length vector, an invalid wildcard trie, a default action of zero and a bound of zero. The counters and both epochs are zero and the staging registers are zero. A key accepted in that state returns the default action with ``res_hit_o`` low and reads no RAM.

RAM contents are undefined after power-up and after every reset, because a reset that arrives during a RAM access can corrupt the word being accessed. After reset, write every filter word, every root entry and every node you use before you set a table's length vector or wildcard register. A key or a host access in the first cycle after reset is accepted normally.
