Kerry-ACL verification plan
===========================

Kerry-ACL is verified at the top level against a transaction-level reference model written from the interface specification. Table images are produced by a Python table builder that is also written from the specification, and every generated case is checked by an independent Python model of the search procedure before the testbench sees it. Only the hardest units get a testbench of their own. This document describes the testbench, the test inputs and the tests, and says what each test covers and what is left out.

Testbench
---------

The top-level testbench (``kac_tb``) is module-based SystemVerilog with tasks. It runs one test per simulation, chosen with ``+test=<name>``, on one case directory.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Role
   * - AXI4-Lite master BFM
     - Runs ``prog.txt`` step by step and checks every response and read value it names
   * - Key source
     - Sends the keys of ``keys.txt`` in order with random valid stalls and tags
   * - Result sink
     - Takes results with random back-pressure
   * - Reference model
     - SV package that searches the rule list of each table version linearly by rule ID. It knows nothing of filters, roots or tries
   * - Scoreboard
     - Checks that every key gets exactly one result, in key order, with its tag, and that the result equals the reference result of the table version in force (either version around a publish). Applies the bound and the ``expect.txt`` overrides described below
   * - Filter monitor
     - Watches the probes retired by the filter and flags a negative probe of any prefix listed in ``filter.txt``

The table builder (``dv/scripts/kac_tables.py``), the rule-set generator (``dv/scripts/kac_ruleset.py``) and the search model (``dv/scripts/kac_search.py``) are described by their ``--help``. ``python3 dv/scripts/kac_cases.py --out build/cases`` writes every generated case in about 45 seconds on one core, the same files on every run. For each case it replays ``prog.txt`` on a model of the registers and RAMs, runs the search procedure of the interface specification on the result, and compares every key with the reference before it moves on. It also checks that the tries hold exactly the rules of the list and that each threshold is the lowest rule ID of its trie. A disagreement stops the script with ``FAIL kac_cases`` and a non-zero exit.

Case files
----------

Each case is a directory. All numbers are hexadecimal unless noted, and a line starting with ``#`` is a comment.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - File
     - Contents
   * - ``tables.txt``
     - ``<table> <key_type> <default_action> <bound>``, one line per table used
   * - ``rules.txt``
     - ``<rule_id> <table> <key_type> <src> <src_len> <dst> <dst_len> <sport_lo> <sport_hi> <dport_lo> <dport_hi> <proto> <proto_any> <action>``. Addresses have 32 digits, with an IPv4 address in the low 32 bits. Prefix bits below the length are zero
   * - ``rules.<n>.txt``
     - Rule list of table version n in update cases. ``rules.txt`` is version 0
   * - ``prog.txt``
     - Host program, one step a line (table below)
   * - ``keys.txt``
     - ``<table> <key> <reads>``, the key in 74 digits. ``reads`` is the number of node reads that the search procedure needs with no bound, or FFFF when not computed
   * - ``filter.txt``
     - ``<table> <key_type> <len> <prefix>`` for every source prefix entered in the filter
   * - ``expect.txt``
     - Only in fault cases. ``<key_index> <hit> <rule> <action> <error>``, where the key index counts the key lines of ``keys.txt`` from zero and error is the value of ``res_error_o``. The listed result replaces the reference result for that key
   * - ``stats.txt``
     - Comments only. Figures that the generator measured on the case

.. list-table:: Program steps
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Action
   * - ``W <addr> <data>``
     - AXI write, OKAY expected
   * - ``X <addr> <data>``
     - AXI write, SLVERR expected
   * - ``R <addr> <data>``
     - AXI read, OKAY and the data expected
   * - ``RX <addr>``
     - AXI read, SLVERR and zero expected
   * - ``DRAIN``
     - Read ``COMMIT_EPOCH``, then poll ``DRAIN_EPOCH`` until it has reached that value
   * - ``PUBLISH <n>``
     - The next ``W`` is the single publishing write that moves the tables from version n-1 to version n

The program starts from reset. It reads ``ID`` and ``PARAMS``, writes all seven staging registers, then the node words, all 4,096 root entries, all 256 filter words and last the settings of every table in ``tables.txt``. Fault cases then commit their corrupted words. The load ends with a read of ``COMMIT_EPOCH`` and, in some cases, a read-back of every table register. In update cases the load is followed by a ``DRAIN``, and each update then writes its new words into free words, sets new filter and length bits, publishes, drains and reclaims.

You must treat every step before the first ``DRAIN`` or ``PUBLISH`` line as the load, or the whole file when it has neither, and send keys only after the load. From then on, a key's result must equal the reference result of version n-1 or version n, where n is the last publish whose write was issued before the key was accepted. After the ``DRAIN`` that follows publish n, only version n is correct. Update cases set every bound to 1FFF and their reads column to FFFF, because a lookup that straddles a publish may read nodes of both versions.

A key overruns its bound when its reads value is greater than the bound of its table, and its expected result is then a miss with the default action and ``res_error_o`` 01. A reads value equal to the bound gives the normal result. In ``node_parity`` and ``root_parity``, the keys listed in ``expect.txt`` reach the corrupted word by the search procedure and expect the parity error. The other keys expect the reference result.

Generator parameters
--------------------

The ACL-style sets are drawn by ``kac_ruleset.py`` with these parameters. Each set is named by its seed, which is the case name.

.. list-table:: ACL-style IPv4 sets
   :header-rows: 1
   :widths: 28 72

   * - Parameter
     - Value
   * - Distinct sources
     - One per eight rules (512 for 4,096 rules), each used by at least one rule, chosen by later rules with Zipf weights of exponent 0.8
   * - Source lengths (weight)
     - /32 30, /24 25, /16 12, /8 4, /20 /22 /23 4 each, /28 5, /26 /27 /29 /30 3 each
   * - Source addresses
     - Under 16 random /8 sites, random below
   * - Source wildcards
     - 10% of the rules drawn after the pool
   * - Destination lengths (weight)
     - /32 40, /24 30, /16 10, any 10, /28 4, /20 3, /8 3, under 32 random /8 sites
   * - Protocol
     - TCP 55%, UDP 25%, ICMP 5% and any 15%. ICMP and any rules match every port
   * - Source ports
     - Any 80%, 1024 to 65535 12%, one well-known port 8%
   * - Destination ports
     - One well-known port 50%, any 25%, 1024 to 65535 15%, a well-known port plus 1 to 100 10%
   * - Priority
     - Sorted by source length plus half the destination length plus Gaussian noise of deviation 12, source wildcards last
   * - Source-length sweep
     - ``acl4k_len16``, ``acl4k_len24`` and ``acl4k_len32`` take exactly 16, 24 and 32 distinct source lengths: the twelve lengths above first, then the longest missing ones
   * - Keys
     - Half drawn inside a random rule (random bits below each prefix, ports inside the ranges, TCP, UDP or ICMP for a wildcard protocol), half random (random addresses and source port, a well-known destination port half the time, TCP, UDP, ICMP or a random protocol)

The IPv6 sets use the same rules with source lengths /128 20, /64 30, /48 20, /56 10, /32 8, /40 4, /96 4 and /112 4, destination lengths /128 35, /64 30, /48 10, any 10, /56 5, /32 5 and /96 5, and addresses under 8 random /24 sites. The random sets (``ipv4_random_1k``, ``ipv6_random``) draw both lengths uniformly from 0 to W, random addresses, port ranges that are any a third of the time, and a wildcard protocol 30% of the time.

Test list
---------

The findings are DR1 to DR14 of the document "Design review".

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Case
     - What the test checks
     - Size
     - Finding
   * - ``example13``
     - The reference document's example, where the key (110101, 101000, 53, 25, 4) returns R4. Register map: ID, VERSION, PARAMS, read-only and write-only behaviour, unmapped addresses, commits out of range, commit epoch, settings read-back
     - 13 rules, 414 keys
     - Requirements
   * - ``ipv4_random_1k``
     - 1,000 random IPv4 rules against linear search
     - 2,500 keys
     - Requirements
   * - ``ipv6_random``
     - 600 random IPv6 rules against linear search
     - 1,500 keys
     - Requirements
   * - ``tables8_mix``
     - All eight tables, four IPv4 and four IPv6, keys of every table interleaved
     - 1,800 rules, 3,000 keys
     - Requirements
   * - ``k1_collision``
     - Two prefixes of one table and one of another table forced onto one k1, so one trie holds rules of two tables
     - 212 rules, 1,080 keys
     - Requirements
   * - ``false_positive``
     - Keys whose probe is positive only by filter collision and leads into a trie with no matching source
     - 3,000 rules, 600 keys
     - Requirements
   * - ``visited_full``
     - Keys with 20 positive k1, and one group where a k1 repeats after the visited set is full, so its trie is searched twice
     - 140 rules, 140 keys
     - Requirements
   * - ``commit_in_flight``
     - One publish that rewrites a trie while 16 lookups are in flight. Each result must match version 0 or 1
     - 1,000 rules, 2,000 keys
     - Requirements
   * - ``back_to_back_publish``
     - Two updates on two tries, each publish followed by a drain
     - 1,000 rules, 2,000 keys
     - DR11
   * - ``wildcard_key_type``
     - Each table's ``WILDCARD`` names a trie of the other key type whose rule would match every key if it were decoded. No result may show it
     - 449 rules, 1,500 keys
     - DR1, DR12
   * - ``type_mismatch_k1``
     - An IPv4 and an IPv6 table with prefixes forced onto shared k1 values, and keys that reach a root entry of the other type
     - 2,040 rules, 1,200 keys
     - DR1
   * - ``moved_to_wildcard``
     - Rules moved to the wildcard trie of a table with no length-0 rules, then a hitless replacement of that wildcard trie by a ``WILDCARD`` publish
     - 701 rules, 1,100 keys
     - DR2
   * - ``long_list``
     - A list of 1,100 any-any rules at the wildcard root. Table 0 has a bound of 1,100 and table 1 a bound of 1,099, so the longest key passes in one and overruns in the other
     - 2,200 rules, 20 keys
     - DR3
   * - ``bound_cases``
     - Four tables with bounds chosen so that some keys need exactly the bound and others one read more
     - 1,200 rules, 1,315 keys
     - DR3, DR10
   * - ``node_parity``
     - An IPv4 word in each bank, the bank-0 word of one IPv6 pair and the bank-1 word of another, committed with wrong parity
     - 700 rules, 3,000 keys
     - Requirements
   * - ``root_parity``
     - A root entry of an IPv4 trie and one of an IPv6 trie that IPv4 keys reach only by false positive, committed with wrong parity
     - 1,800 rules, 2,023 keys
     - Requirements
   * - ``full_update``
     - Twelve modifications of a full 4,096-rule IPv4 table under traffic, each within the 48 spare words per bank
     - 4,000 keys
     - DR4
   * - ``many_tries``
     - Keys with ten positive nested prefixes each, longest prefix lowest priority, so every trie is walked. Meant to fill the trie-queue pool
     - 3,000 rules, 2,000 keys
     - DR14
   * - ``acl4k``
     - Throughput over 20,000 lookups with no back-pressure, at most 8.6 cycles per lookup
     - 4,096 rules
     - DR7
   * - ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len32``
     - Throughput against the number of enabled source lengths
     - 4,096 rules, 20,000 keys
     - DR8
   * - ``ipv6_2k``
     - IPv6 throughput, at most 17.2 cycles per lookup
     - 2,048 rules, 20,000 keys
     - Requirements
   * - ``latency_ipv4_32``
     - Idle latency with all 32 lengths enabled and the only positive at length 2, in the last probe group. At most 48 cycles
     - 32 rules, 16 keys
     - DR5
   * - ``latency_ipv6_128``
     - Idle latency with 128 lengths enabled and the only positive at length 3. Measured and reported
     - 128 rules, 16 keys
     - DR6

The following findings need tests that use the cases above in another way, and the testbench adds them: a ``BOUND`` write under traffic on ``bound_cases`` (DR10), a reset in mid-traffic followed by a full reload, with a key and a host access in the first cycle after reset (DR13), and result back-pressure that fills all 32 result slots. DR9 is covered by the cell count of ``make synth``, not by a test.

Generated set properties
------------------------

``kac_cases.py`` writes these figures to ``stats.txt``. The false-positive rate counts the probes of source prefixes that are not in the set and come out positive.

.. list-table::
   :header-rows: 1

   * - Case
     - Prefixes
     - Lengths
     - Filter bits set (k1 half, k2 half)
     - False positives
   * - ``acl4k``
     - 512
     - 12
     - 11.7%, 11.8%
     - 1.28%
   * - ``acl4k_len16``
     - 512
     - 16
     - 11.5%, 11.9%
     - 1.26%
   * - ``acl4k_len24``
     - 512
     - 24
     - 11.8%, 11.9%
     - 1.59%
   * - ``acl4k_len32``
     - 512
     - 32
     - 11.6%, 11.6%
     - 1.26%
   * - ``ipv6_2k``
     - 256
     - 8
     - 6.2%, 6.1%
     - 0.34%

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - Front end
     - Positive lengths per key (0, 1, 2 to 4, 5 to 16, over 16). A repeated k1 dropped. Visited set full. A false positive that reaches a valid root. Root entry invalid, of the other key type, and beaten by its threshold. Bank conflict replay in each filter half. All 128 lengths of an IPv6 table
   * - Walk
     - Priority rule ending a trie by a match and by its ID. A list ended by a match, by an ID and by a null pointer. A walk reaching depth W. A trie skipped at its start by the best so far. The wildcard trie searched, skipped by its threshold, invalid, and of the other key type. The trie-queue pool full. Both banks read in one cycle. An IPv6 pair and an IPv4 word contending for a bank
   * - Errors
     - Bound overrun with the count equal to the bound. Node parity in bank 0, bank 1 and each word of an IPv6 pair. Root parity on a valid and on a wrong-type entry. A stopped lookup discarding later tries
   * - Host
     - Every commit target. A commit and a lookup read on one RAM word in one cycle. A key accepted in the cycle the commit epoch advances. A counter read in the cycle a result leaves. A read and a write in progress together
   * - Flow control
     - All 16 contexts busy. All 32 result slots taken. Key valid held while ready is low. Result ready low for over 100 cycles

Not covered
-----------

The cases never publish twice within one drain. The specification leaves that result undefined, so there is nothing to compare against. Epoch wrap at 2^16 needs 65,536 commits and is not run. A flipped filter bit, which the specification allows to cause a miss, is not injected. Updates generated by the builder always publish by a root-entry commit or a ``WILDCARD`` write. The third form, a node commit that changes one pointer of a reachable word, is not generated.

Testbench and tests
-------------------

The top-level testbench drives the block only through its ports, apart from one monitor that reads the probe nets of the front end. Each part is a module or package in ``dv/tb``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Role
   * - ``kac_tb``
     - Clock, reset, the block (``u_dut``), the scoreboard, the reset and bus checks, the cycle watchdog and the tests
   * - ``kac_axi_bfm``
     - AXI4-Lite master with random valid delays and random ``bready`` and ``rready`` stalls. Plays ``prog.txt`` and keeps a shadow of each table's bound and default action
   * - ``kac_key_src``
     - Key source with random stalls. Sends the keys of ``keys.txt`` in order with 8-bit wrapping tags
   * - ``kac_res_sink``
     - Result receiver with no back-pressure, random back-pressure, or long stalls of 200 to 600 cycles
   * - ``kac_ref_pkg``
     - Reads the case files and finds each key's result in every table version by a linear search of the rule list
   * - ``kac_crc_pkg``
     - Bit-serial CRC-32 as zlib computes it, checked at start-up against the standard check value 0xCBF43926
   * - ``kac_filter_mon``
     - Checks every probe group and every retired probe on the nets ``alloc``, ``grp`` and ``token`` of the top level

The scoreboard records every accepted key with its tag, its admission cycle, the last table version whose publishing write had completed, and the bounds and default actions that may apply to it. A bound or default-action write makes both the old and the new value acceptable from the start of the write until the cycle after its response. Every result must then carry the tag of the oldest outstanding key and equal one of the allowed outcomes:

* the reference result of any version from the one recorded at admission to the last one whose publish had been issued when the result left,
* a bound overrun (hit low, rule zero, default action, error 01) when the key's reads value is known and above the bound,
* for a key listed in ``expect.txt``, exactly the listed outcome.

A result with no outstanding key, a second result for a key, a result dropped or changed before ``res_ready_i``, or ``key_ready_o`` high with 32 results outstanding stops the test. At the end of every test the scoreboard reads ``LOOKUPS``, ``HITS``, ``OVERRUNS`` and ``PARITY_ERRORS`` and compares them with the results it counted since the last reset, and checks that ``DRAIN_EPOCH`` equals ``COMMIT_EPOCH``.

The filter monitor learns each context's table, key type and source address from ``alloc`` in the cycle of the key handshake. For every probe it recomputes the CRC of the table, masked source and length and compares k1 and k2, and checks that the lengths of a context fall strictly and stay within 1 to W. It keeps the probes in issue order and matches each token against them. A probe whose table, length and prefix are listed in ``filter.txt`` must come out as a positive token. Because ``filter.txt`` describes the final version, this check is switched off in update cases and only the hash check remains there.

While ``rst_ni`` is low, the testbench checks at both clock edges that ``key_ready_o``, the three AXI ready outputs, ``res_valid_o``, ``s_axi_bvalid_o`` and ``s_axi_rvalid_o`` are low. The host model also checks that a write's address and data are accepted in the same cycle, that at most one write and one read are open, and that responses stay stable until taken.

Running a test
~~~~~~~~~~~~~~

``make test`` builds the testbench into ``build/top/obj`` and runs every test of ``TOP_TESTS`` in ``dv/tb/tests.mk``, which also gives each test its case (``CASE_<test>``) and plusargs (``ARGS_<test>``). To run one test by hand from the repository root, use for example::

   build/top/obj/Vkac_tb +verilator+rand+reset+2 +verilator+seed+1 +test=acl4k \
     +case=build/cases/acl4k +axi_fast +perf=throughput +figure=ipv4_throughput +target=8.6

Other plusargs are ``+key_stall=<percent>`` (default 10), ``+sink_ready=<percent>`` (default 60) and ``+max_cycles=<n>`` (default 3,000,000), past which the watchdog fails the test. ``+axi_fast`` removes the host stalls to shorten the load of large cases.

Tests
~~~~~

Every test named after a case loads the case, sends all of its keys with random key stalls and random result back-pressure, and checks every result. In update cases the keys are sent again until the update program has finished, and the test fails unless at least one lookup was in flight across a publish. The other tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Test
     - Case
     - Checks
   * - ``example13``
     - ``example13``
     - The key (110101, 101000, 53, 25, 4) returns R4, besides the scoreboard checks
   * - ``regs``
     - ``example13``
     - Reset values, SLVERR and zero data at unmapped addresses, ignored writes to read-only registers, staging read-back, field widths of the table registers, ``LENGTH0`` bit 0 following the ``WILDCARD`` valid bit, one epoch step per table write and per accepted commit, SLVERR and no epoch step for commits out of range, ``DRAIN_EPOCH`` holding the epoch of the oldest outstanding key, then a reset, the case traffic and the counters
   * - ``axi_split_write``
     - none
     - Write address and data offered in different cycles must still be accepted together
   * - ``reset_mid_traffic``
     - ``ipv4_random_1k``
     - Reset asserted between clock edges with keys, results and a host access in flight. Ports idle in reset, no result for a dropped key, a key, a write and a read in the first cycle after reset, register values after reset, then a full reload and the whole key set again
   * - ``backpressure_full``
     - ``ipv4_random_1k``
     - Long result stalls. All 32 result slots are taken at some point and never more
   * - ``bound_change``
     - ``bound_cases``
     - ``BOUND`` and ``DEFAULT_ACTION`` rewritten every 10 to 80 cycles under traffic, with bounds around each key's read count. Both overruns and clean results must occur
   * - ``acl4k``, ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len32``, ``ipv6_2k``
     - same name
     - Throughput with no key stalls and no back-pressure: cycles from the first key accepted to the last result, divided by the lookups
   * - ``latency_ipv4_32``, ``latency_ipv6_128``
     - same name
     - One key at a time on an idle engine. The figure is the worst latency from key handshake to result over the keys with at most four positive probes (counted by the filter monitor) and at most eight node reads

A performance test prints one line per figure, such as ``FIGURE ipv4_throughput cycles_per_lookup=6.04 target<=8.6``, with ``MISSED`` appended when the target is not met. A missed figure does not fail the test, and it is listed as a known issue.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the interface specification leaves room, the testbench takes the following readings.

* A write is accepted when both channels are valid, so ``awready`` and ``wready`` are checked to complete their handshakes in the same cycle even when the master offers them apart.
* A key in the first cycle after reset must find ``key_ready_o`` high. A host access in that cycle must complete normally but may be accepted later.
* ``PUBLISH`` lines are numbered by their order in ``prog.txt``, since rule lists are numbered consecutively.
* Unaligned addresses and the bits of ``LENGTH1`` to ``LENGTH4`` above length 32 of an IPv4 table are not checked, because the specification does not say what they read back.
* A commit out of range is checked for its response and for the unchanged epoch, but not for the RAM contents it must leave alone.
