Kerry-ACL LPM engine microarchitecture
======================================

The LPM engine runs up to eight lookups at once, one per lookup context. The contexts form a ring, so keys are admitted at the tail and results leave from the head in key order, with no separate reorder buffer. Every lookup walks its table's tree through one single-port node memory, and the memory serves one node read or one commit write each cycle. A lookup reads one node every three cycles, so three or more walking contexts keep the memory busy. The behaviour seen at the ports is given in the LPM engine interface specification.

.. code-block:: text

   key bus ---> kac_lpm_ctx ---start---> kac_lpm_walk <---read/step---> kac_lpm_node
                8 contexts               node memory                     parity, 7 compares,
                key store                RAM arbiter                     branch, select,
                ring order               pointer and level               format check
   result bus <-- kac_lpm_ctx <---done------'
   AXI4-Lite ---> kac_lpm_reg: root registers, staging word, commit, epochs, counters

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Holds
     - Does
   * - ``kac_lpm_reg``
     - Root registers, 33 staging words, commit address, commit epoch, counters
     - AXI4-Lite slave through the shared ``kac_axil_slave``. Drives the commit to the node memory and counts returned results
   * - ``kac_lpm_ctx``
     - Eight contexts: key, tag, default next hop, admission epoch, state and result
     - Admits a key into the tail context, latches the table's root register, starts the walk or completes a depth-0 lookup at once, takes finished walks, returns the head result and gives the drain epoch
   * - ``kac_lpm_walk``
     - Node memory, pointer, level, depth and ready flag per context, read stage
     - Grants the memory each cycle to a commit, or else to the ready context nearest the head, and applies each step that ``kac_lpm_node`` returns
   * - ``kac_lpm_node``
     - Compare stage registers
     - Checks parity, compares the address with the seven keys, counts the branch, checks the format and selects the child pointer or the result

Shared definitions are in ``kac_lpm_pkg``: widths, the node word and root register layouts, and one packed struct for each interface below. The engine shares the classifier's assertion macros (``kac_assert.svh``), RAM wrapper (``kac_ram_sp``), clock-gate wrapper (``kac_clkgate``) and AXI4-Lite slave (``kac_axil_slave``).

Interfaces between units
------------------------

Every struct carries a ``valid`` bit. Each is a strobe, a one-cycle pulse with no back-pressure, and its receiver acts on it in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Struct
     - From, to
     - Contents and timing
   * - ``kac_lpm_commit_t``
     - reg to walk
     - Node address, the staged word and the address select, which equals valid but has no reset. Valid for the one cycle in which the word is written, the cycle after the ``COMMIT`` write is accepted
   * - ``kac_lpm_start_t``
     - ctx to walk
     - Context, root pointer and depth of an admitted key of depth 1 to 7, in its acceptance cycle
   * - ``kac_lpm_read_t``
     - walk to node
     - Context and last-level flag of the node read whose data the memory returns in this cycle
   * - ``kac_lpm_step_t``
     - node to walk
     - Outcome of a read, two cycles after its grant: the next pointer, or done with the leaf result and the error flags
   * - ``kac_lpm_done_t``
     - walk to ctx
     - Context, leaf result and error flags of a finished walk, in the cycle of its last step
   * - ``kac_lpm_count_t``
     - ctx to reg
     - Hit and error flags of the result that leaves, with ``res_fire``

The context of the read in its data cycle also goes from the walk to the context unit, which returns that context's key address to the compare stage in the same cycle. The head context index goes from the context unit to the walk for the arbiter's priority.

Read loop
---------

A node read takes three cycles, and a context can be granted again in the cycle after its step.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Cycle
     - Unit
     - Work
   * - t
     - walk
     - The arbiter grants one ready context and drives its pointer to the node memory. The context leaves the ready set
   * - t + 1
     - node
     - The memory returns the word. The parity of each slice is checked and the address is compared with the seven keys in parallel. The compare results, parity result, kind, count and slots are registered
   * - t + 2
     - node, walk
     - The branch is the count of used keys not above the address. The format is checked and the slot of the branch selected. The walk registers the next pointer and level and marks the context ready, or ends the walk and hands the result to the context unit
   * - t + 3
     - walk
     - The context can be granted again

The compare of cycle t + 1 runs from the memory's clock-to-output through a 128-bit magnitude compare to the stage registers. The key arrives through an eight-way multiplexer from the key store, in parallel with the memory access. In the synthesized netlist the arbiter's path from the head index to the address pins of the 27 node-memory macros is the longest, because one gate drives all 27 before placement buffers the net.

A lookup of depth D accepted in cycle a is first granted in cycle a + 1, and its last step is in cycle a + 3D. Its result is offered from cycle a + 3D + 1 when it is at the head. This holds for depth 0 too, where the result is offered from cycle a + 1. An idle engine therefore returns a depth-7 lookup 22 cycles after acceptance.

Arbiter
~~~~~~~

A commit takes the memory in its cycle, and no read is granted in that cycle. Otherwise the arbiter grants the ready context nearest the head of the ring, by a priority search that starts at the head index. The host port accepts its next write only after a commit's response, so commits come at most once every three cycles. The oldest ready context waits at most one cycle. A younger one also waits while older contexts take the memory, so the bound is per walk and not per read. A walk ends within 106 cycles of its start, which allows seven older walks of depth 7 ahead of it, its own three-cycle loop and a commit in every third cycle. An assertion checks this bound in every simulation.

Contexts
--------

Each context is free, walking or done. A key is admitted when the tail context is free, and the tail advances. The context stores the key address, tag, the default next hop of the table's root register and the commit epoch, all through one clock gate per context, because these fields change only at admission. A key of depth 0 enters the done state at once with a miss. Any other key enters the walking state and the walk starts in the same cycle.

A finished walk moves its context to the done state and writes its result: the leaf's hit flag and next hop, cleared to a miss on an error, and the error flags. The head context's result is offered on the result bus while it is done, with the default next hop in place of the stored one on a miss, and the result handshake frees the context and advances the head.

The drain epoch is the admission epoch of the first walking context found from the head in ring order, or the commit epoch when no context is walking. Contexts are admitted in ring order, so that context is the oldest walking one.

Node memory
-----------

The node memory is one ``kac_ram_sp`` of ``NodeWords`` words of 1,044 bits. In the macro build the wrapper maps 2,048 words onto 27 columns of 2,048 x 39 macros, and a 512-word build onto two rows of five 256 x 256 macros. In a commit the memory's address and write data come from the commit address and the staging words of ``kac_lpm_reg``, which are not reset. The address multiplexer is switched to the commit address by a copy of the commit strobe that has no reset either, and that copy loads zero at the first clock edge in reset because no write is accepted then. Only the chip enable and write enable come from reset control state, so a reset during a commit can cut the write of the addressed word but never moves it to another word. A read takes its address from the per-context pointers, which are not reset, through the arbiter's choice, which is. A reset can move a read's address, but the write enable is low then and the lookup is dropped.

Host registers
--------------

``kac_lpm_reg`` decodes the host address through ``kac_axil_slave``, which handles the handshakes of both channels, holds one write and one read at a time and registers the read data. A ``COMMIT`` write in range sets the commit strobe for one cycle, and the write response is given in the following cycle, after the memory write. A root register write updates the register at the end of its acceptance cycle. Both advance the commit epoch at the end of the cycle in which they take effect. Staging words and root registers sit behind clock gates, and the staging words have no reset.
