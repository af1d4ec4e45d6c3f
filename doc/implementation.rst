Implementation
==============

The block is laid out as one flat instance in the OpenROAD flow on IHP SG13G2. ``make pnr`` runs the whole flow from the RTL (synthesis, floorplan, placement, clock tree, global and detailed routing, fill and the final extraction) in ``$(BUILD)/pnr`` with the settings of the synthesis configuration and its constraints, and then checks the result. ``make gls`` simulates the netlist of ``make synth`` in Icarus against the reference model, and ``make gls_pnr`` the netlist of ``make pnr``. None of these targets is part of CI.

Floorplan
---------

The die is 3000 by 860 um, and the core sits 20 um inside it, so the power ring fits in the margin. The core is wide because the ten SRAM macros have all their signal pins on one long edge, and each macro row can then face the logic. Five macros form a row along the top edge in R0, and five form a row along the bottom edge, mirrored (MX) so that their pins face up. The macros of a row are spread evenly across the core width, 10 um from the core edge. The union-find tables sit at the right-hand end, where the tall forest and peel macros are staggered so that at least 228 um of logic rows remain between any two macros that face each other.

===========================================  =================  =============  ======  ================
Instance                                     Macro              Size (um)      Row     x (um)
===========================================  =================  =============  ======  ================
``u_window_store.u_ram_x``                   64x64              784.5 x 64.4   top     42 to 827
``u_window_store.u_ram_z``                   64x64              784.5 x 64.4   top     849 to 1634
``u_scheduler.u_queue_ram``                  64x64              784.5 x 64.4   top     1656 to 2440
``u_forest.u_vertex_table`` lower            1024x16            236.8 x 336.5  top     2462 to 2699
``u_forest.u_vertex_table`` upper            512x16             236.8 x 191.3  top     2721 to 2958
``u_growth.u_status`` macros 0 to 2          64x64              784.5 x 64.4   bottom  57 to 2485
``u_fusion_queue.u_queue_ram``               256x16             236.8 x 118.8  bottom  2522 to 2759
``u_peel.u_tree_table``                      1024x8             146.9 x 336.5  bottom  2796 to 2943
===========================================  =================  =============  ======  ================

A halo of 20 um is kept free of standard cells around every macro by cutting the placement rows, which leaves a channel for the pin escapes. The macros take 505,000 um2 of the 2,417,000 um2 core. ``syn/macro_place.tcl`` stops the flow if a pattern does not match exactly one macro, if a macro is left out of the rows, or if two facing macros leave less than 100 um of logic rows between their halos.

Power grid
~~~~~~~~~~

The standard-cell grid is the one of the platform: Metal1 rails on every row, TopMetal1 and TopMetal2 stripes at a 75.6 um pitch and a ring on TopMetal1 and TopMetal2. The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns. A macro grid puts Metal5 stripes (1.8 um wide, 9 um pitch, power and ground alternating) over every macro, with vias down to the Metal4 columns and up to the TopMetal1 stripes. Note that a VDD! column covers only the lower 38.8 um of the macro and the VDDARRAY! column the rest, so the pitch was chosen to put at least one power stripe over each part of even the 64.4 um tall macros. Both pins are joined to VDD and VSS! to VSS.

``syn/macro_power.tcl`` runs after the grid is built and stops the flow unless every Metal4 supply column of every macro has a via to a Metal5 stripe of its own net and each supply pin has vias up to TopMetal1 over its macro. It handles the R0 and MX orientations of the rows. In the run below every column was joined (68 VDD!, 64 VDDARRAY! and 68 VSS! columns on a 64x64 macro, 20, 16 and 20 on the 16-bit macros, 12, 8 and 12 on the 1024x8), with between 38 and 114 vias to TopMetal1 per pin. With the Metal5 pitch widened to 40 um in a copy of the grid script, the check failed as it should, on the VDDARRAY! columns of the three top-row 64x64 macros.

Constraints
-----------

The clock is the specification's 15.625 ns (64 MHz). The ports are timed against ``clk_io``, a virtual clock with the same period. The blocks that drive our inputs and take our outputs hang off the same clock tree as we do, so their flops see about the same insertion delay as ours, and ``clk_io`` carries that delay as source latency, which the flow keeps when it propagates the clocks. A port then launches or captures where a neighbouring flop would. Before the tree is built, ``clk`` carries an ideal network latency of 1.0 ns, which the propagated tree replaces.

One constraint file serves both corners, and our own tree is about twice as fast at the fast corner as at the slow one. The latency of ``clk_io`` is therefore a range and not one figure. Its minimum lies below the earliest sink of our tree at the fast corner and its maximum above the latest sink at the slow corner, over the extracted layouts of this block so far (0.399 ns and 1.180 ns, taken out to 0.35 ns and 1.20 ns), which leaves some room for the tree of the next layout. STA takes the end of the range that is worse for each check, at both corners. An input's hold check launches at 0.35 ns and its setup check at 1.20 ns, and an output's hold check captures at 1.20 ns and its setup check at 0.35 ns. A neighbour anywhere on a tree like ours is covered this way, at the price of hold cells on the ports. ``make pnr`` checks that the extracted tree of the layout lies inside the range.

======================================  =====================  ==================================================
Constraint                              Value                  Reason
======================================  =====================  ==================================================
Clock ``clk``                           15.625 ns (64 MHz)     the specification's clock
Clock uncertainty, setup                0.25 ns                jitter and margin
Clock uncertainty, hold                 0.10 ns                margin only, both edges come from one clock edge
Latency of ``clk_io`` (source), min     0.35 ns                below the earliest sink of our tree at the fast
                                                               corner
Latency of ``clk_io`` (source), max     1.20 ns                latest sink of our tree at the slow corner
Ideal latency of ``clk``                1.0 ns                 tree estimate before clock-tree synthesis
Input delay, every data input, max      4.0 ns                 source flop clock-to-output (0.5 ns) and 3.5 ns
                                                               of logic and wire
Input delay, every data input, min      0.15 ns                clock-to-output of a lightly loaded
                                                               ``sg13g2_dfrbp_1`` at the fast corner
Output delay, every output, max         4.0 ns                 receiving logic, wire and setup
Output delay, every output, min         0.1 ns                 a buffer and wire (0.2 ns at the fast corner) less
                                                               the receiving flop's hold time (at most 0.1 ns)
Input drive, output load                ``sg13g2_buf_4``,
                                        20 fF
Max transition, every pin               1.0 ns                 the cells' own limit (2.507 ns) is the edge of
                                                               their delay tables and lets a 1.6 ns net pass
                                                               repair, and 1.0 ns is the SRAM default
Hold margin (``HOLD_SLACK_MARGIN``)     0.20 ns                repair target of the flow, not in the SDC
======================================  =====================  ==================================================

``rst_n`` is one of the data inputs, so it is timed like the rest. There are no timing exceptions. ``make synth`` checks that every input but ``clk`` and every output has both a minimum and a maximum delay on both edges and that no timing endpoint is unconstrained. The STA here has no query for the delays of a port, so ``syn/timing.tcl`` writes the constraints back out and reads the delays from that file.

``make synth`` also fails when any path runs from an input to an output through logic alone. Every input reaches a flop first and every output comes from a flop, so the count must be 0. A path between two ports is timed from ``clk_io`` to ``clk_io`` and takes the latency range at both ends. Its hold check then wants 0.7 ns of logic before any repair margin (the latency range, the two minimum delays and the hold uncertainty), and the hold cells that give it at the fast corner cost several times that at the slow one. ``syn/timing.tcl`` first finds the outputs that any input reaches and then tries every input against each of them, so the report lists each pair of ports once, with its setup slack, and the count is of pairs and not of paths. The worst setup slack is printed for flop-to-flop, input-to-register and register-to-output paths on their own.

The hold margin covers the change from the global-route estimate, which the last hold repair works against, to the extraction. It moved hold slack by up to 0.37 ns with the platform's wire RC and was aimed past the remaining error with the fitted RC below. ``make pnr HOLD_SLACK_MARGIN=0.30`` overrides it for one run.

Wire estimates
~~~~~~~~~~~~~~

Until the final extraction, the flow estimates wire parasitics from a resistance and capacitance per um of each routing layer. ``syn/layer_rc.tcl`` replaces the platform's values with a fit to the extraction of a routed layout of this block: ``make pnr_rc`` takes the net table of the last finished layout (global-route length and vias per layer, extracted resistance and capacitance per net) and ``syn/fit_layer_rc.py`` fits one value per layer and per via by least squares. The fit below comes from the first run.

=======  ==================  =================  ==================  =================
Layer    Fitted R (ohm/um)   Fitted C (fF/um)   Platform R          Platform C
=======  ==================  =================  ==================  =================
Metal2   0.79                0.121              2.54                0.169
Metal3   0.56                0.174              1.54                0.183
Metal4   0.32                0.134              0.63                0.166
Metal5   0.50                0.164              0.68                0.086
=======  ==================  =================  ==================  =================

The fitted vias come out between 13 and 29 ohm, against 2 ohm in the platform's file. The technology LEF gives 0.103 ohm per square (0.52 ohm/um at the minimum width) and 20 ohm per via for Metal2 to Metal5, which is close to the fit. Metal4 carries only about 1 % of the wire, so its values are the least certain.

Checks of make pnr
~~~~~~~~~~~~~~~~~~

The flow writes a layout report (``syn/layout_report.tcl``) after the final extraction, and ``syn/pnr_report.py`` prints it with the figures of each stage and fails when a figure misses its target or cannot be found. When a slack is negative it lists the violating endpoints per corner, grouped as macro pins, outputs, flops and others.

====================================  ===================================================
Figure                                Target
====================================  ===================================================
Unrouted signal nets                  0
Detailed-router DRC violations        0
Antenna violations after routing      0
Setup and hold slack, slow and fast   0 ns or more each
Clock insertion, both corners         inside the latency range of ``clk_io``
Ports without a min and a max delay   0
Unconstrained timing endpoints        0
====================================  ===================================================

The report also counts the standard cells of the layout by kind (logic, clock buffers and dummy loads, hold cells, antenna diodes, tie cells), from the names that the flow gives the cells it adds. The specification's limit of 35,000 cells applies to ``make synth``, as its target says, so the layout's count is printed and not judged. A layout adds clock buffers, hold cells, antenna diodes and tie cells to the synthesized netlist, and hold repair must be free to add what it needs. The check of the clock insertion keeps the port constraints honest, because the port checks are only pessimistic while our own tree lies inside the range given to ``clk_io``.

Layout runs
-----------

The current tree passed ``make pnr`` in one run of 73 minutes with ``NUM_CORES=4`` on a machine shared with other builds, with the constraints above, a hold margin of 0.20 ns, no setup margin, and the slew and capacitance margins of 30 % and 20 %. The setup and hold columns are the worst over both corners, as the flow reports them per stage. The last row comes from the extracted layout.

==================  ======  ===========  ========  =======  ==========
Stage               Cells   Utilisation  Setup ns  Hold ns  Run time s
==================  ======  ===========  ========  =======  ==========
Floorplan           39,886  0.411         6.121    -0.835   20
Global placement    34,773  0.389         0.846    -0.680   176
Resizing            35,007  0.391         1.560    -0.680   46
Clock tree          39,831  0.426         1.129     0.200   81
Global route        39,949  0.427         0.371     0.178   441
Final               40,031  0.427         0.416     0.032   164
==================  ======  ===========  ========  =======  ==========

The hold repair after the clock tree found 3,798 endpoints short of the margin and inserted 4,447 delay cells, and the one after global routing found 13 and inserted 14. Detailed routing ended with no DRC and no antenna violation.

==================================  ===========================================
Figure                              Current run
==================================  ===========================================
Standard cells                      40,031 (29,974 logic, 377 clock, 4,461
                                    hold, 107 antenna, 5,112 tie)
Utilisation                         0.427 (cells alone 0.276 of the rows)
Setup slack, slow and fast          +0.416 ns, +8.409 ns
Hold slack, slow and fast           +0.303 ns, +0.032 ns
Worst slew against its limit        0.498 ns of 0.595 ns (slow), 0.335 ns of
                                    0.380 ns (fast), both at an SRAM data pin
Transition violations               0 at each corner
Clock insertion, slow               0.916 to 1.137 ns
Clock insertion, fast               0.442 to 0.569 ns
Router DRC and antenna violations   0 and 0
Unrouted nets                       0
Ports without both delays           0
Unconstrained endpoints             0
==================================  ===========================================

The extracted tree lies inside the range of ``clk_io``, with its earliest fast-corner sink 0.092 ns above the lower bound and its latest slow-corner sink 0.063 ns below the upper one. The global-route estimates were 0.045 ns pessimistic for setup and 0.146 ns optimistic for hold at the fast corner, where three quarters of the hold margin went.

The worst setup path at the slow corner (+0.416 ns) starts at the scheduler's context register (``u_scheduler.ctrl.ctx``) and ends at an address pin of the forest's vertex table. In the layout of the 1.0 RTL, the thirty endpoints with less than 1 ns of setup slack all had their worst path from the basis bit of that register. They ended at the address, data and enable pins of the forest's vertex table, the forest's path-splitting queue and its write-data register, the enables of the window store macros and the extractor's request register. The basis is set before ``basis_start`` and held to the end of the basis, but it is timed as a one-cycle path from one flop to logic across the whole die. Copies of the context next to each unit would shorten these paths. Synthesis merges flops with equal inputs, so the copies need a kept module of their own, and that is left for a later change.

Earlier runs
~~~~~~~~~~~~

The 1.0 RTL passed ``make pnr`` in 43 minutes with ``NUM_CORES=8`` (39,631 cells, setup +0.371 ns slow, hold +0.050 ns fast). Four runs before it routed cleanly but missed. The first, on a tree of 36,025 cells with the platform's wire RC, missed hold and gave the fitted wire RC and the range of ``clk_io``. Two runs of the tree before the reset and the APB response were registered missed setup at the slow corner, the better by 0.266 ns on the growth row register (about 30 levels from the candidate read pointer of the growth issue unit) and on the APB read path from ``psel`` and ``paddr`` to ``prdata``, and the other, with a setup margin of 0.20 ns, by 0.557 ns. The setup margin was dropped after it. The first run of the 1.0 RTL met setup (+0.324 ns) and hold (+0.075 ns at the fast corner) but failed the transition check on 56 pins of output port nets, up to 1.315 ns against the 1.0 ns limit. The last slew repair had seen those nets at 1.00 ns with the global-route estimates, and the extraction put them about 30 % higher, which the slew margin now covers.

Gate-level simulation
---------------------

``make gls`` reads the netlist that ``make synth`` writes (``results/ihp-sg13g2/ufd/base/1_2_yosys.v`` under ``$(BUILD)/synth``) with the standard-cell models and the SRAM models of the PDK, in Icarus. ``make gls_pnr`` runs the same bench on the netlist of ``make pnr`` (``6_final.v`` under ``$(BUILD)/pnr``), which also holds the clock buffers, hold delay cells and tie cells. The flow has already taken the fill cells and antenna diodes out of it. The SRAM models are compiled with ``FUNCTIONAL``, because their timing variant drives the memory through the delayed nets of its specify block.

The clock tree of the routed netlist reaches the flops through zero-delay buffers, so a flop clocked through fewer buffers could pass its new value to one clocked through more in the same time step. The bench therefore gives every flop a clock-to-output delay of 0.1 ns by SDF (one file per flop master, written by ``dv/gls/reset_flops.py``) and fails any flop output that changes in the time step of its clock edge. The run tests the logic with an ideal clock and leaves timing to STA. Icarus reports an SDF line that it cannot apply and carries on, so any SDF message in the log fails the run.

A small C program (``dv/gls/gls_vectors.c``) generates one experiment with the seeded noise of the reference model, feeds every input beat to the whole-block model and writes the input beats, the expected output beats and their counts into files that the bench reads with ``$readmemh``. The files are made at build time in ``$(BUILD)/gls``.

The bench starts the netlist with every flop and memory word unknown and drives ``rst_n`` low at the first eight clock edges. The block registers ``rst_n``, so its units are reset at edges 2 to 9 and the ports open in the cycle after edge 9. From the first edge on, the bench checks in every cycle that the control outputs (``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq``) are known, that all five are low up to edge 9 and that ``irq`` stays low. PREADY and PSLVERR must be low and PRDATA 0 outside an access phase, and PRDATA must be 0 in the access phase of a write. ``m_axis_tdata``, ``m_axis_tlast`` and ``m_axis_tuser`` are payload and are compared, unknown bits included, on every beat that TVALID qualifies. The bench reads ID with its setup phase in the first cycle with ``rst_n`` high, which must take exactly one wait state, then reads CTRL, writes it with its reset value and reads it again, each without a wait state. It then sends the experiment with marks on every beat and compares every output beat with the expected one, while ``m_axis_tready`` is low one cycle in four. After the last beat it reads STATUS, ERR_FLAGS, ROUNDS and WINDOWS. Inputs change 1 ns after the rising edge and outputs are sampled at the falling edge, so the zero-delay netlist never races the bench.

The bench also checks every flop that reset sets. ``dv/gls/reset_flops.py`` reads the netlist into Yosys with the cell functions of the standard-cell library and lets ABC reduce the logic in three runs. Every unit sees reset through the flop that registers ``rst_n``, so tying ``rst_n`` low alone would make only that flop's next state constant. The first two runs tie ``rst_n`` low and high, and a flop whose next state follows ``rst_n`` is the reset register. The script stops if any other flop takes a constant from ``rst_n`` directly. The third run reduces a copy of the netlist with the reset register's output tied low, and a flop whose D input becomes a constant there is one that reset sets, whatever the state of the other flops. The script writes a task with one comparison per flop into ``$(BUILD)/gls/reset_flops.vh``. After edge 8 and again after edge 9, every listed flop must hold its constant and the reset register the value of ``rst_n`` it last sampled. A flop that is still unknown there shows X-pessimism in the reset logic that synthesis built, for example a next state that reduces to ``!(q | !q)`` under reset. That is 0 in silicon, but a simulator cannot resolve it from an unknown ``q``.

The default experiment is seed 2, six rounds at p = q = 1 %. It has 24 input beats and 15 output beats (six records, one of them with a flip, and a trailer with 17 frame bits set). The run takes 615 cycles, which Icarus simulates in about 7 seconds. Generating the vectors, the reset list and the compiled bench adds about a minute.

Result
~~~~~~

``make gls`` passes on the netlist of ``make synth`` of the current tree (34,776 cells). The reset register is found, and 1,188 of the 3,592 flops have a constant next state under the registered reset. All of them hold their reset values after edge 8 and after edge 9, every control output is known in each of the 615 cycles, 15 of 15 output beats match the model, and every register read matches with the wait states of the specification. ``make gls_pnr`` passes on the routed netlist of the current run (39,924 cells, since the flow leaves the 107 antenna diodes out of it), with the same 1,188 reset flops, 615 cycles and 15 of 15 beats.

An earlier netlist of the scheduler left ``u_scheduler.head_ptr[0]`` unknown after reset in just this way, and ``m_axis_tvalid`` then became unknown in cycle 51. In the RTL the reset branch sets that pointer whatever the other signals are, so the unknown came from the way synthesis built the logic and not from the RTL. The current netlist builds it differently, and no RTL change was made for it. Because the cause lies in how synthesis restructures the logic, it can come back with any netlist, and the reset check above reports it by flop name. We confirmed that by planting exactly that logic on ``u_scheduler.head_ptr[0]`` in a copy of the netlist: the check reported that flop and the run failed, although all 15 output beats of this short experiment still matched.
