Kerry-ACL verification plan
===========================

Kerry-ACL is verified at the top level against a transaction-level reference model written from the interface specification. Table images are produced by a Python table builder that is also written from the specification, and every generated case is checked by an independent Python model of the search procedure before the testbench sees it. Only the hardest units get a testbench of their own.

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

The table builder (``dv/scripts/kac_tables.py``), the rule-set generator (``dv/scripts/kac_ruleset.py``) and the search model (``dv/scripts/kac_search.py``) are described by their ``--help``. ``python3 dv/scripts/kac_cases.py --out build/cases`` writes every generated case in about 80 seconds on one core, the same files on every run. For each case it replays ``prog.txt`` on a model of the registers and RAMs, runs the search procedure of the interface specification on the result, and compares every key with the reference before it moves on. It also checks that the tries hold exactly the rules of the list and that each threshold is the lowest rule ID of its trie. A disagreement stops the script with ``FAIL kac_cases`` and a non-zero exit.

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
     - ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len25``, ``acl4k_len26``, ``acl4k_len27``, ``acl4k_len28`` and ``acl4k_len32`` take exactly 16, 24, 25, 26, 27, 28 and 32 distinct source lengths: the twelve lengths above first, then the longest missing ones
   * - Keys
     - Half drawn inside a random rule (random bits below each prefix, ports inside the ranges, TCP, UDP or ICMP for a wildcard protocol), half random (random addresses and source port, a well-known destination port half the time, TCP, UDP, ICMP or a random protocol)

The IPv6 sets use the same rules with source lengths /128 20, /64 30, /48 20, /56 10, /32 8, /40 4, /96 4 and /112 4, destination lengths /128 35, /64 30, /48 10, any 10, /56 5, /32 5 and /96 5, and addresses under 8 random /24 sites. The random sets (``ipv4_random_1k``, ``ipv6_random``) draw both lengths uniformly from 0 to W, random addresses, port ranges that are any a third of the time, and a wildcard protocol 30% of the time.

Test list
---------

The findings are DR1 to DR14 and DR22 of the document "Design review".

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
   * - ``ipv4_upper_bits``
     - Four IPv4 tables (1, 2, 4 and 6) whose keys carry non-zero bits above bit 31 of both addresses, drawn at random, as an IPv4-mapped address, all ones or a single bit. Table 1 enables every source length from 1 to 32 with nested prefixes, and the other tables hold /1 and /32 source prefixes crossed with /32 and /1 destinations. Every result must equal the reference, and the filter monitor checks the hash of every probe and that no entered prefix probes negative
     - 719 rules, 2,070 keys
     - Requirements
   * - ``update_node_publish_v4``
     - Eight updates of an IPv4 table, each published by a node commit that changes one pointer of a reachable word. They insert into the middle and at the tail of a list at depth 6, delete from that list, replace a subtree, graft one onto a null child, prune one, and insert into a list at the root of a trie and of the wildcard trie. Every publish must see at least 16 lookups outstanding, and each result must match the version before or after it
     - 1,000 rules, 2,000 keys
     - Requirements
   * - ``update_node_publish_v6``
     - The same seven updates on an IPv6 table, without the wildcard trie. Each publish commits only the bank-0 word of the pair, which holds the pointers
     - 640 rules, 2,000 keys
     - Requirements
   * - ``acl4k``
     - Throughput over 20,000 lookups with no back-pressure, at most 8.6 cycles per lookup
     - 4,096 rules
     - DR7
   * - ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len25``, ``acl4k_len26``, ``acl4k_len27``, ``acl4k_len28``, ``acl4k_len32``
     - Throughput against the number of enabled source lengths, at most 8.6 cycles per lookup at each. The filter retires about 3.1 probes per cycle at full groups and about 3.0 on the generated sets, so the target is crossed at 25 lengths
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
     - Idle latency with 128 lengths enabled and the only positive at length 3. At most 48 cycles
     - 128 rules, 16 keys
     - DR6
   * - ``latency_ipv6_len49``, ``latency_ipv6_len50``
     - Idle latency with IPv6 lengths 1 to 49 and 1 to 50 enabled and one rule at length 1 in table 2. At most 48 cycles. The last 16 keys are source addresses that a search over the filter banks picks as the slowest
     - 1 rule, 2,016 keys
     - DR6
   * - ``latency_ipv6_len128``
     - Idle latency with all 128 IPv6 lengths enabled and one rule at length 3 in table 2, with 16 searched keys as above. At most 48 cycles
     - 1 rule, 2,016 keys
     - DR6
   * - ``latency_deep_ipv4_26``, ``latency_deep_ipv4_27``, ``latency_deep_ipv4_32``
     - Idle latency of lookups that read eight nodes, with IPv4 lengths 1 to N enabled in table 1, where N ends the test name. Eight rules share one /1 source prefix and have destination prefixes of lengths 0 to 7 on one path, one ordinary rule per node, and only the deepest one matches the keys. Every key has its only positive probe at length 1, and the last 16 are searched as above. At most 48 cycles. N = 26 is the largest count whose keys meet the target and N = 27 the smallest that misses it
     - 8 rules, 2,016 keys
     - DR22
   * - ``latency_deep_ipv6_33``, ``latency_deep_ipv6_34``, ``latency_deep_ipv6_128``
     - The same with IPv6 lengths 1 to N enabled in table 2. N = 33 is the largest count whose keys meet the target and N = 34 the smallest that misses it
     - 8 rules, 2,016 keys
     - DR22
   * - ``latency_multi_ipv4_25``, ``latency_multi_ipv4_26``, ``latency_multi_ipv4_32``
     - Idle latency of lookups whose eight node reads are spread over five tries, with IPv4 lengths 1 to N enabled in table 1. Every key has positive probes at lengths 4 to 1 of four nested source prefixes, whose tries are read two, two, one and one nodes deep, and then reads two nodes of the wildcard trie. Only the last rule read matches, so every trie is searched. Each change of trie costs the walk a cycle, so no shape of eight reads is slower. The last 16 keys are searched for a late length-4 probe, which starts the walk. At most 48 cycles. N = 25 is the largest count whose keys meet the target and N = 26 the smallest that misses it
     - 8 rules, 2,016 keys
     - DR22
   * - ``latency_multi_ipv6_29``, ``latency_multi_ipv6_30``, ``latency_multi_ipv6_128``
     - The same with IPv6 lengths 1 to N enabled in table 2. N = 29 is the largest count whose keys meet the target and N = 30 the smallest that misses it
     - 8 rules, 2,016 keys
     - DR22

The following findings need tests that use the cases above in another way, and the testbench adds them: a ``BOUND`` write under traffic on ``bound_cases`` (DR10), a reset in mid-traffic followed by a full reload, with a key and a host access in the first cycle after reset (DR13), and result back-pressure that fills all 32 result slots. The latency target is also measured on the generated keys of ``acl4k`` and ``ipv6_2k`` (tests ``latency_acl4k`` and ``latency_ipv6_2k``). DR9 is covered by the cell count of ``make synth``, not by a test.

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
   * - ``acl4k_len25``
     - 512
     - 25
     - 11.7%, 11.6%
     - 1.32%
   * - ``acl4k_len26``
     - 512
     - 26
     - 11.9%, 11.7%
     - 1.34%
   * - ``acl4k_len27``
     - 512
     - 27
     - 11.8%, 11.8%
     - 1.32%
   * - ``acl4k_len28``
     - 512
     - 28
     - 11.8%, 11.9%
     - 1.13%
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

Every point is a concurrent cover written with ``KAC_COVER`` from ``kac_assert.svh``. It sits in the unit that holds its state, or in the testbench module ``kac_tb_cover`` when it is seen at the ports or needs the case files. The name starts with its group: ``fe_``, ``walk_``, ``err_``, ``host_`` or ``flow_``. ``make coverage`` merges the runs of all tests and counts the points of each group in the tables below. It fails when a listed point is not compiled or never hit, and when the design holds a cover with a group prefix that the tables do not list. A point that no test can hit must be moved into a table titled "Not hit" in this section, with its reason in the last column. The report then prints it as a listed exclusion. No point is listed as not hit at present.

The covers of ``kac_walk`` are compiled only when ``FORMAL`` is not defined, because the cover task of the walk proof would otherwise have to reach them at its reduced sizes. Note that a test that fails stops at ``$fatal`` and writes no coverage, so its points count only when another test also hits them.

.. list-table:: Front end
   :header-rows: 1
   :widths: 30 40 12 18

   * - Cover
     - Point
     - Unit
     - Hit by
   * - ``fe_positive_lengths_0``
     - The last token of a key closes it with no positive length
     - ``kac_root``
     - ``tables8_mix``
   * - ``fe_positive_lengths_1``
     - The same with one positive length
     - ``kac_root``
     - ``commit_in_flight``
   * - ``fe_positive_lengths_2_to_4``
     - The same with 2 to 4 positive lengths
     - ``kac_root``
     - ``example13``
   * - ``fe_positive_lengths_5_to_16``
     - The same with 5 to 16 positive lengths
     - ``kac_root``
     - ``many_tries``
   * - ``fe_positive_lengths_over_16``
     - The same with more than 16 positive lengths
     - ``kac_root``
     - ``visited_full``
   * - ``fe_repeated_k1_dropped``
     - A positive token whose k1 is already in the visited set is dropped without a root read
     - ``kac_root``
     - ``many_tries``
   * - ``fe_visited_full``
     - A positive token with a new k1 reads its root entry while the visited set holds 16 values
     - ``kac_root``
     - ``visited_full``
   * - ``fe_false_positive_valid_root``
     - A positive probe of a source prefix that is not in ``filter.txt`` reads a valid root entry of its key type
     - ``kac_tb_cover``
     - ``false_positive``
   * - ``fe_root_invalid``
     - A root entry read for a positive probe is invalid
     - ``kac_root``
     - ``commit_rewrite``
   * - ``fe_root_other_type``
     - A valid root entry read for a positive probe has the other key type
     - ``kac_root``
     - ``type_mismatch_k1``
   * - ``fe_root_beaten``
     - A valid root entry of the right type is dropped because its threshold is not below the best match
     - ``kac_root``
     - ``visited_full``
   * - ``fe_filter_replay_k1``
     - A probe that lost its bank in the k1 half is read again from the probe window
     - ``kac_bloom``
     - ``ipv4_random_1k``
   * - ``fe_filter_replay_k2``
     - The same in the k2 half
     - ``kac_bloom``
     - ``ipv4_random_1k``
   * - ``fe_ipv6_all_lengths``
     - A key of an IPv6 table with all 128 lengths enabled starts hashing
     - ``kac_hash``
     - ``ipv6_all_lengths``, ``tb_kac_hash``

.. list-table:: Walk
   :header-rows: 1
   :widths: 30 40 12 18

   * - Cover
     - Point
     - Unit
     - Hit by
   * - ``walk_prio_end_match``
     - A priority rule ends its trie by a match
     - ``kac_match``
     - ``tables8_mix``
   * - ``walk_prio_end_id``
     - A priority rule that does not match ends its trie because its ID is not below the best
     - ``kac_match``
     - ``ipv4_random_1k``
   * - ``walk_list_end_match``
     - An ordinary word ends its list by a match
     - ``kac_match``
     - ``commit_in_flight``
   * - ``walk_list_end_id``
     - An ordinary word that does not match ends its list because its ID is not below the best
     - ``kac_match``
     - ``ipv4_random_1k``
   * - ``walk_list_end_null``
     - An ordinary word that does not match and beats the best ends its list by a null next pointer
     - ``kac_match``
     - ``many_tries``
   * - ``walk_depth_w``
     - A node word at depth W (32 or 128) is read
     - ``kac_match``
     - ``deep_trie``, ``tb_kac_walk``
   * - ``walk_trie_skipped_by_best``
     - A trie taken from the queue is skipped without a read because its threshold is not below the best
     - ``kac_walk``
     - ``ipv4_random_1k``
   * - ``walk_wild_searched``
     - The wildcard trie starts with a read
     - ``kac_walk``
     - ``tables8_mix``
   * - ``walk_wild_skipped``
     - The wildcard trie is skipped at its start by its threshold
     - ``kac_walk``
     - ``tables8_mix``
   * - ``walk_wild_invalid``
     - The wildcard register is read with its valid bit clear
     - ``kac_walk``
     - ``many_tries``
   * - ``walk_wild_other_type``
     - The wildcard register is read with valid set and the other key type
     - ``kac_walk``
     - ``wildcard_key_type``
   * - ``walk_pool_full``
     - A trie waits at the root unit because the trie-queue pool is full
     - ``kac_walk``
     - ``many_tries``
   * - ``walk_both_banks``
     - Two IPv4 words, one in each bank, are read in one cycle
     - ``kac_walk``
     - ``many_tries``
   * - ``walk_pair_ipv4_contend``
     - An IPv6 context and an IPv4 context are ready for a read in the same cycle
     - ``kac_walk``
     - ``tables8_mix``
   * - ``walk_step_issue``
     - A context issues its next read in the cycle of the verdict on its last one
     - ``kac_walk``
     - ``deep_trie``
   * - ``walk_step_waits``
     - A context whose verdict goes on within the trie loses its bank in that cycle and waits in the ready state
     - ``kac_walk``
     - ``many_tries``

.. list-table:: Errors
   :header-rows: 1
   :widths: 30 40 12 18

   * - Cover
     - Point
     - Unit
     - Hit by
   * - ``err_overrun_at_bound``
     - A lookup with a non-zero bound overruns when its read count equals the bound
     - ``kac_walk``
     - ``bound_cases``
   * - ``err_node_parity_bank0``
     - An IPv4 word read from bank 0 fails parity
     - ``kac_match``
     - ``node_parity_bank0``, ``tb_kac_walk``
   * - ``err_node_parity_bank1``
     - An IPv4 word read from bank 1 fails parity
     - ``kac_match``
     - ``node_parity``
   * - ``err_node_parity_pair_word0``
     - The bank-0 word of an IPv6 pair fails parity
     - ``kac_match``
     - ``node_parity``
   * - ``err_node_parity_pair_word1``
     - The bank-1 word of an IPv6 pair fails parity
     - ``kac_match``
     - ``node_parity``
   * - ``err_root_parity_valid``
     - A root entry that fails parity reads as valid with the key's type
     - ``kac_root``
     - ``root_parity``
   * - ``err_root_parity_other_type``
     - A root entry that fails parity reads as valid with the other key type
     - ``kac_root``
     - ``root_parity``
   * - ``err_stopped_discards_trie``
     - A stopped or aborted lookup drops a trie that arrives or one from its queue
     - ``kac_walk``
     - ``bound_cases``

.. list-table:: Host
   :header-rows: 1
   :widths: 30 40 12 18

   * - Cover
     - Point
     - Unit
     - Hit by
   * - ``host_commit_node0``
     - A commit to node bank 0
     - ``kac_reg``
     - every loaded case
   * - ``host_commit_node1``
     - A commit to node bank 1
     - ``kac_reg``
     - every loaded case
   * - ``host_commit_root``
     - A commit to the root table
     - ``kac_reg``
     - every loaded case
   * - ``host_commit_filter``
     - A commit to the Bloom filter
     - ``kac_reg``
     - every loaded case
   * - ``host_commit_read_filter``
     - A filter commit takes a bank in the cycle where a probe needs the same word
     - ``kac_bloom``
     - ``commit_rewrite``, ``tb_kac_bloom``
   * - ``host_commit_read_root``
     - A root commit holds back the read of the same entry
     - ``kac_root``
     - ``commit_rewrite``
   * - ``host_commit_read_node``
     - A node commit takes a bank in the cycle where a ready context needs the same word
     - ``kac_walk``
     - ``commit_rewrite``, ``tb_kac_walk``
   * - ``host_key_at_epoch_step``
     - A key is accepted in the cycle at whose end the commit epoch advances
     - ``kac_tb_cover``
     - ``bound_change``
   * - ``host_counter_read_at_result``
     - A read of ``LOOKUPS``, ``HITS``, ``OVERRUNS`` or ``PARITY_ERRORS`` is accepted in the cycle a result leaves
     - ``kac_tb_cover``
     - ``commit_rewrite``
   * - ``host_read_write_together``
     - A write and a read are both accepted and not yet answered
     - ``kac_tb_cover``
     - ``reset_mid_traffic``

.. list-table:: Flow control
   :header-rows: 1
   :widths: 30 40 12 18

   * - Cover
     - Point
     - Unit
     - Hit by
   * - ``flow_contexts_all_busy``
     - All 16 lookup contexts are busy
     - ``kac_keyq``
     - ``ipv4_random_1k``
   * - ``flow_result_slots_full``
     - 32 accepted keys have no result yet
     - ``kac_tb_cover``
     - ``backpressure_full``
   * - ``flow_key_held_not_ready``
     - ``key_valid_i`` is high while ``key_ready_o`` is low
     - ``kac_tb_cover``
     - ``ipv4_random_1k``
   * - ``flow_result_stall_over_100``
     - A result has waited with ``res_ready_i`` low for more than 100 cycles
     - ``kac_tb_cover``
     - ``backpressure_full``

Four top-level tests exist to reach points that the other top-level tests miss. The unit testbenches hit some of these points as well.

.. list-table:: Tests for cover points
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - What it checks
     - Case
   * - ``commit_rewrite``
     - Commits every loaded node word, valid root entry and non-zero filter word again with its own value while the keys run six times, so that commits meet lookup reads of the same word. It first adds the filter bits of four key prefixes whose k1 has no valid root entry. Every result must still equal the reference. ``LOOKUPS`` and ``HITS`` are read throughout, and each value must lie between the counts before and after the read
     - ``example13``
   * - ``node_parity_bank0``
     - One busy bank-0 IPv4 word committed with wrong parity. The keys that reach it expect the parity error, the others the reference result. In ``node_parity`` every key that reaches the corrupted bank-0 word meets the corrupted bank-1 word first
     - 500 rules, 1,500 keys
   * - ``deep_trie``
     - An IPv4 and an IPv6 table, each with one trie that holds a rule at every destination length of one path, and keys that leave the path at every depth or reach depth W
     - 162 rules, 400 keys
   * - ``ipv6_all_lengths``
     - The ``latency_ipv6_128`` case as an ordinary test with key stalls and back-pressure. The latency test stops at its missed target and writes no coverage
     - ``latency_ipv6_128``

Not covered
-----------

The cases never publish twice within one drain. The specification leaves that result undefined, so there is nothing to compare against. A flipped filter bit, which the specification allows to cause a miss, is not injected.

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
     - Plays ``prog.txt`` through the AXI4-Lite master ``kac_axil_master``, which it shares with the LPM engine's testbench and which adds random valid delays and random ``bready`` and ``rready`` stalls. Keeps a shadow of each table's bound and default action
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

Other plusargs are ``+key_stall=<percent>`` (default 10), ``+sink_ready=<percent>`` (default 60) and ``+max_cycles=<n>`` (default 3,000,000), past which the watchdog fails the test. ``+axi_fast`` removes the host stalls to shorten the load of large cases. In an update case, ``+publish_in_flight=<n>`` fails the test unless at least n lookups were outstanding (accepted and not yet returned) in some cycle of every publishing write.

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
   * - ``epoch_wrap``
     - ``commit_in_flight``
     - About 60,000 back-to-back ``DEFAULT_ACTION`` writes to a table with no keys bring the commit epoch to FFF8 under traffic. The results are then held until all 32 slots are taken, the publish lands at epoch FFFE and the epoch steps on past the wrap to 0040, while ``DRAIN_EPOCH`` must stay at the epoch of the oldest held key. After the results are released and the drain epoch has reached FFFE, the retired root word is overwritten with a catch-all rule of ID 0, which no version holds, and traffic continues on the new table. Every ``COMMIT_EPOCH`` and ``DRAIN_EPOCH`` read is checked against the epochs that the outstanding keys recorded
   * - ``acl4k``, ``acl4k_len16``, ``acl4k_len24``, ``acl4k_len25``, ``acl4k_len26``, ``acl4k_len27``, ``acl4k_len28``, ``acl4k_len32``, ``ipv6_2k``
     - same name
     - Throughput with no key stalls and no back-pressure: cycles from the first key accepted to the last result, divided by the lookups
   * - ``latency_ipv4_32``, ``latency_ipv6_128``, ``latency_ipv6_len49``, ``latency_ipv6_len50``, ``latency_ipv6_len128``, ``latency_deep_ipv4_26``, ``latency_deep_ipv4_27``, ``latency_deep_ipv4_32``, ``latency_deep_ipv6_33``, ``latency_deep_ipv6_34``, ``latency_deep_ipv6_128``, ``latency_multi_ipv4_25``, ``latency_multi_ipv4_26``, ``latency_multi_ipv4_32``, ``latency_multi_ipv6_29``, ``latency_multi_ipv6_30``, ``latency_multi_ipv6_128``
     - same name
     - Idle latency on the directed latency sets, as defined below
   * - ``latency_acl4k``, ``latency_ipv6_2k``
     - ``acl4k``, ``ipv6_2k``
     - Idle latency over all 20,000 generated keys of the set, as defined below

The latency target covers every lookup on an idle engine with at most four positive lengths and eight node reads, so the latency tests send one key at a time. Each key is offered four cycles after the previous result has left, with no back-pressure, and its latency is counted in cycles from the key handshake to the result handshake. A key qualifies when the filter monitor counts at most four positive probes for it and its reads value in ``keys.txt`` is at most eight. The other keys are sent and checked but not counted. The figure is the worst latency over the qualifying keys, and the mean is printed beside it.

A performance test prints one line per figure, such as ``FIGURE ipv4_throughput cycles_per_lookup=6.03 target<=8.6`` or ``FIGURE latency_acl4k latency_cycles=43 mean=25.80 target<=48 keys=10203``, with ``MISSED`` appended when the target is not met. The test then finishes its other checks and fails with the reason ``missed target``. A test whose target is known to be missed is listed in ``dv/known_issues.txt`` with the figure it misses and its measured value. ``make test`` counts it as a known failure only when it fails on that target alone, with a figure no worse than the listed one. A performance test run without ``+figure`` or ``+target`` fails at once.

Tests on the macro build
~~~~~~~~~~~~~~~~~~~~~~~~

``macro_example13``, ``macro_many_tries``, ``macro_ipv6_random`` and ``macro_full_update`` run the cases and plusargs of the test named after ``macro_`` on a second build of the testbench, in ``build/top_macro/obj``. It is compiled with ``KAC_MACROS`` and the models in ``syn/models``, so that the RAM and register-file wrappers tile the ASAP7 macros as they do in synthesis, the clock gates are the model of the platform's clock-gate cell, and each wrapper selects its read data by the row of its last read. Every check of the named test runs, the internal assertions included. ``make test`` runs them with the other top-level tests, and ``make coverage`` leaves them out.

Three memories of the classifier span more than one row of macros: the root table (two rows of 2,048 words), each node memory (2,048 words, then its 48 spare words in 64 x 256 macros) and the body and link register files of the trie-queue pool (two rows of 32 entries). A count of the reads of each row, taken on a copy of the wrappers and not kept in the tree, showed that every one of the four tests reads the second row of the root table, that ``many_tries`` alone reads the second row of the pool's register files and that ``full_update`` alone reads the spare node words. Mutant M102, which updates the pool's row register only in cycles without a read, fails ``macro_many_tries`` on the pool's link assertion (``pool_step_link_a``). With the assertions compiled out, the same fault stalls the lookups until the cycle watchdog ends the test.

The LPM engine and the flow table have no such build: their macro builds are linted and elaborated, and their netlists with the macro models run only in the gate-level checks, which are not part of ``make ci``.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the interface specification leaves room, the testbench takes the following readings.

* A write is accepted when both channels are valid, so ``awready`` and ``wready`` are checked to complete their handshakes in the same cycle even when the master offers them apart.
* A key in the first cycle after reset must find ``key_ready_o`` high. A host access in that cycle must complete normally but may be accepted later.
* ``PUBLISH`` lines are numbered by their order in ``prog.txt``, since rule lists are numbered consecutively.
* Unaligned addresses and the bits of ``LENGTH1`` to ``LENGTH4`` above length 32 of an IPv4 table are specified but not yet checked by ``regs``.
* A commit out of range is checked for its response and for the unchanged epoch, but not for the RAM contents it must leave alone.
* An epoch read may return any value that the epoch held between the cycle its address was accepted and the cycle its data was taken. A key accepted while a commit or table-register write is open may record the epoch from before or after that write, because the specification places the step only before the write response.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the reorder buffer and on the walk engine at reduced sizes. Each proof has a ``prove`` task and a ``cover`` task, and the target fails unless every task passes. Both ``prove`` tasks close by k-induction, so their properties hold in every cycle at the reduced size, not only up to the depth. To run one proof, name its result file, for example ``make build/formal/kac_walk.result``, and read its log in ``build/formal/kac_walk.log``.

.. list-table::
   :header-rows: 1
   :widths: 14 34 26 26

   * - Unit
     - Size
     - ``prove``
     - ``cover``
   * - ``kac_rob``
     - 8 result slots
     - k-induction at 12 global clock steps (6 cycles)
     - 40 steps, 9 of 9 reached
   * - ``kac_walk``
     - 4 pool entries, 4 node words per bank, 3 active contexts, bounds of at most 3 reads
     - k-induction at 4 cycles
     - 24 cycles, 6 of 6 reached

The reorder buffer proof runs from a global clock because the head cache is clock-gated. Its register files are replaced by an array model with the same read timing, in which a read of the word being written returns any value. The proof shows that:

* slots leave in allocation order, each exactly once, and no more than 8 are taken,
* a result that leaves equals the last value written to its slot since allocation, with the tag and commit epoch of that allocation, for any lookup the solver chooses to watch,
* the drain epoch is the epoch of the oldest taken slot, or the commit epoch when no slot is taken,
* the result payload holds while ``res_ready_i`` is low.

The cover task reaches each way in which a write or an allocation can meet the refill of the head cache, and for each one a watched lookup that leaves afterwards. A result is written to the slot being fetched in the cycle the head leaves, a result is written in the cycle the fetched data return, or a key is allocated in the cycle the head leaves while only two slots are taken. The unit testbench ``tb_kac_rob`` forces the same three timings at every head position with the register-file wrappers in place, then runs random traffic with a full buffer and a reset in mid-traffic. It checks every result, tag, drain epoch and ``slot_avail_o`` against its own record of the slots, and fails unless each timing occurred at least 50 times and at every head position.

The walk engine proof replaces the compare unit, the root unit, the host and the node RAM contents by free inputs. Assumptions hold them to the contracts between units: keys are allocated only to free contexts, tries arrive only for live contexts whose front end is not done and are held while stalled, and each lane answers two cycles after its read is issued. The proof shows that:

* a lookup starts only on a free context and completes once, after its front end is done, with no trie queued and no read in flight,
* a context has at most one node read in flight, and a lane answers only a read in flight,
* no read is issued once the count has reached the bound latched at allocation,
* a bank takes at most one read per cycle and none in the cycle of a commit to it,
* the trie-queue pool neither loses nor creates entries, and each list holds only its own entries and links,
* a trie leaves its context's queue unchanged and after every trie pushed before it, for any trie the solver chooses to watch.

The induction needs invariants that tie the harness, the context states, the read counts, the scheduler ages and the pool lists to each other. They are kept at the end of the harness in ``dv/formal/kac_walk.sby`` and are proved with the rest.

Every property listed above is also a concurrent assertion that runs in every simulation. So are the induction invariants of the walk proof, over all 16 contexts and 64 pool entries. Where the proof follows one trie of its choosing through the pool, simulation locates every queued trie in every cycle. Three invariants only restate the reduced sizes of the harness and have no simulation form (contexts past the third are never allocated, bounds are at most 3, and lane requests name one of the first three contexts). The induction invariants of the reorder buffer proof also run in simulation, at 32 slots and with the register files in place, against a record of every slot write kept beside them. They tie the sequence number of each taken slot to the head, and both cache entries and the read in flight to the stored slots. Simulation watches the next lookup allocated after the previous watched one has left, and states two of the watch invariants for every taken slot as well (its distance from the head and its complete flag). Neither proof covers liveness, so that every lookup completes is shown by the cover traces and the simulation watchdog, not proved. The full sizes (32 result slots, 64 pool entries and 16 contexts) and the register-file macros are not proved.

Mutants
-------

``make mutants`` runs every row of ``dv/mutants/mutants.tsv`` whose ``ci`` column is yes. ``dv/mutants/run.sh`` applies the one-line fault of each row to its own copy of the tree in ``build/mutants/<id>`` and runs the test that the row names there. The fault is killed when that test fails. When a fault survives and the last column of its row names an eqy proof, the script runs that proof with the unit from ``rtl/`` as gold and the faulty copy as gate, and the row counts as equivalent when every partition is proved. A proof that finds a difference, ends in an error, does not read the faulty file or is undecided after ``MUTANT_PROOF_TIMEOUT`` seconds (600 by default) leaves the fault a survivor, and any survivor fails the target. A row can instead be waived with a written reason, two at most, and no row is waived at present. A row whose test name starts with ``macro_`` runs on the macro build of the testbench (see Tests on the macro build). To run some rows alone, name them, for example ``MUTANT_JOBS=2 dv/mutants/run.sh M21 M30``.

Two classifier faults change only a reset value that never reaches a port. The proofs use eqy's sby strategy, which starts the gold registers unknown and the gate registers at any value and compares an output wherever gold is known, so they cover every sequence of resets, resets in mid-traffic included.

.. list-table::
   :header-rows: 1
   :widths: 8 28 30 34

   * - Row
     - Fault
     - Proof in ``dv/mutants/equiv``
     - Size and method
   * - M21
     - Reset value of ``arrive_complete_q`` in ``kac_rob`` set to one
     - ``kac_rob_arrive_complete.eqy``
     - 32 slots. Every register but ``arrive_q`` and ``arrive_complete_q`` is matched by name, and the partitions of the head cache registers, which hold both arrive registers, are proved by k-induction at depth 3, with PDR for any partition that induction leaves open. About 50 s on one core
   * - M30
     - Reset value of ``older_q`` in ``kac_walk_sched`` set to one
     - ``kac_walk_sched_older.eqy``
     - 16 contexts, the whole unit matched at its ports only, proved by PDR. About 60 s on one core

The clock-gated head cache of ``kac_rob`` is moved onto the ungated clock with an enable (``formalff -declockgate``) before the M21 proof, because eqy steps one global clock.

The M30 proof places the scheduler in a harness (``kac_walk_sched_env.sv``) that passes ready and load requests only for contexts allocated since reset. The fault is not equivalent without that contract, because an age bit that no allocation has rewritten would then decide between two requesting contexts. ``kac_walk`` meets the contract wherever its lanes answer only the reads it issued, as the walk proof assumes. A context then leaves idle only when it is allocated, it bids for a read only in its ready state or in the cycle of the verdict on its own last read, and it requests a queue load only while queued, which the assertion ``idle_queue_a`` and the walk proof rule out for an idle context.

Note that eqy's ``sat`` strategy is not used. With the installed eqy it passed a two-register test design whose gate reset value reached the output, which the sby strategy rejected.

Gate-level checks
-----------------

Two checks run on the netlist that ``make synth`` writes for the whole block at full size, and neither is part of ``make ci``. Run ``make synth`` first.

``make gate-test`` builds the top-level testbench with Verilator on the netlist, with the platform's combinational cell models, the project's macro models and non-blocking models of the flops and the clock gate (``dv/gate/kac_gate_cells.v``), and runs ``example13``. The platform's own sequential models cannot be used there, because Verilator updates them at once and a flop on a gated clock then captures the value launched at the same edge. The netlist keeps none of the internal nets that the filter monitor reads, so the ``KAC_GATE`` define holds the monitor in reset and only its checks are lost. Every other check of the test runs as in RTL simulation.

``make gate-reset`` runs ``dv/gate/kac_gate_reset_tb.sv`` in Icarus with the platform's cell models unchanged and the macro models, so that every flop and every macro output starts at X. During 16 reset cycles every ready and valid output must be low. For 64 idle cycles after reset is released every ready and valid output must be known, a read of ``ID`` must return 0x4B414331, and one key must return a miss with the default action.
