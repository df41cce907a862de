==============
Implementation
==============

The hub is implemented with the stock OpenROAD flow scripts on the ASAP7 PDK. The design has one clock,
``clk_i``, with a target of 450 MHz (2.22 ns). The flow and the PDK are not part of the repository. ``FLOW_HOME``
must point to the ``flow`` folder of an OpenROAD flow installation that contains the ``asap7`` platform, and
every target fails at once when it does not.

The folder ``syn`` contains the flow configuration (``config.mk``), the constraints (``lnh.sdc``), the make rules
(``rules.mk``), the timing script that produces the summaries (``lnh_sta.tcl``), a one-line floorplan hook
(``lnh_unplaced.tcl``), the list of units that a hub keeps as modules (``lnh_units.tcl``) and the search for
combinational paths through those units (``lnh_unit_paths.tcl``). One configuration
and one SDC serve both builds and every unit.

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Target
     - Top
     - Steps and pass condition
   * - ``make synth [BUILD=small|large]``
     - ``lnh_hub_small`` (default) or ``lnh_hub_large``
     - Synthesis, then static timing of the netlist at the WC and BC corners and the unit table. Fails on
       negative setup slack at either corner.
   * - ``make synth-unit UNIT=name [BUILD=small|large]``
     - one unit in the configuration of the build (small by default), see Unit configurations
     - As ``synth``, for units such as ``lnh_tx_replay`` or ``lnh_buf``.
   * - ``make synth-unit UNIT=lnh_port [PORT_CONFIG=upstream|downstream] [BUILD=small|large]``
     - ``lnh_port`` as port 0 (``upstream``, the default) or as port 1 (``downstream``)
     - As ``synth-unit``.
   * - ``make pnr [BUILD=small|large]``
     - ``lnh_hub_small`` (default) or ``lnh_hub_large``
     - The flow up to its final report (floorplan, placement, clock tree, global and detailed routing, filler
       cells), then timing at both corners on the extracted parasitics. Fails on an unrouted net, a detailed
       router DRC violation, or negative setup or hold slack at either corner.
   * - ``make pnr-unit UNIT=name [BUILD=small|large]``
     - one unit, with ``BUILD`` and ``PORT_CONFIG`` as for ``synth-unit``
     - As ``pnr``, for designs too large to lay out whole.
   * - ``make unit-paths [BUILD=small|large]``
     - ``lnh_hub_small`` (default) or ``lnh_hub_large``
     - The RTL in Yosys, no flow. Lists every output of a kept unit that depends on an input of the unit in the
       same cycle (see Paths between units), in ``build/syn/unit_paths_<build>/unit_paths.txt``. Fails only
       when Yosys stops.
   * - ``make gls``
     - ``lnh_hub_small``
     - The flow's synthesis, then a check of the Verilator flip-flop models and simulation of the netlist (see
       Gate-level simulation). Fails when any of its four checks fails.

Each run has its own work folder with the flow's ``logs``, ``reports``, ``results`` and ``objects`` below it. A hub
is built in ``build/syn/lnh_hub_<build>`` and a unit in ``build/syn/<unit>_<build>``, for example
``build/syn/lnh_router_large``. ``lnh_port`` is built in ``build/syn/lnh_port_upstream_<build>`` or
``build/syn/lnh_port_downstream_<build>``. The flow runs on four cores (``SYN_CORES``). The timing script writes
three files to the reports folder of the run. ``lnh_sta_<stage>.txt`` holds one line per figure and ends with
``PASS`` or with ``FAIL`` and the reasons. ``lnh_paths_<stage>.txt`` holds the worst paths of each corner and
check, a listing of the 20 worst endpoints, and the worst path between two registers. ``lnh_units_<stage>.txt``
holds the cells and registers of every unit instance, counted in the netlist (see Unit hierarchy). The stage is
``synth`` or ``final``. The target prints the three files and then one line, ``PASS <target>`` or ``FAIL <target>:
reason``. A missing summary or unit table is a failure.

The summary gives the cell count, the register and macro counts, and for each corner and check the worst slack
with its start point, end point and logic depth. Logic depth is the number of cells between the launching and
capturing registers (or ports), buffers and inverters included. The worst path between two registers is listed
separately (``setup-internal``), because the port delays are estimates.

Unit configurations
-------------------

A unit target passes the parameters of the unit in the chosen build to the flow in ``VERILOG_TOP_PARAMS``, which
the flow hands to slang as ``-G`` options. The file list of the build is read, and the unit's module is the top.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Units
     - ``BUILD=small``
     - ``BUILD=large``
   * - ``lnh_buf``, ``lnh_hubctl``, ``lnh_hubctl_lmp``, ``lnh_hubctl_mbx``, ``lnh_itp``, ``lnh_port``,
       ``lnh_router``, ``lnh_rx_ack``, ``lnh_sched``
     - ``CFG lnh_pkg::LNH_CFG_SMALL``
     - ``CFG lnh_pkg::LNH_CFG_LARGE``
   * - ``lnh_buf_writer``
     - defaults
     - ``ENDPOINT 0 NUM_PORTS 8 BANKS 4 LINES 8 BEAT_BYTES 8 FIRST_SLOT 0 OWN_SLOTS 5``
   * - ``lnh_buf_reader``
     - defaults
     - ``ENDPOINT 0 NUM_SLOTS 27 BANKS 4 LINES 6 BEAT_BYTES 8``
   * - ``lnh_buf_bank``
     - defaults
     - ``NUM_EP 9 BANKS 4 BANK 0``
   * - ``lnh_buf_arb``
     - defaults
     - ``NUM_REQ 18 BANKS 4 BANK 0``
   * - ``lnh_buf_hstore``
     - defaults
     - ``NUM_EP 9 NUM_SLOTS 27``
   * - ``lnh_buf_slots``
     - defaults
     - ``NUM_PORTS 8 NUM_SLOTS 27 NUM_REL 18 PORT0_SLOTS 5``
   * - every other unit
     - defaults
     - refused, because its parameters do not depend on the build

The large values of the pool units are those that ``lnh_buf`` gives its instances in the large build, and they
must be kept equal to them by hand. The writer and the reader are built as those of port 0, which hold the most
lines and carry eight-byte beats. The defaults of the pool units are small sizes, but not exactly those of the
small build. The default writer queues four lines of four-byte beats, where ``lnh_buf`` gives port 0's writer six
lines of eight-byte beats and the other writers five of four. The default reader holds three lines of four-byte
beats, as the readers of the downstream ports and the controller do, where port 0's reader holds four lines of
eight-byte beats.

``PORT_CONFIG`` adds ``PORT 0`` (``upstream``) or ``PORT 1`` (``downstream``) for ``lnh_port`` and is refused for
any other unit. The upstream port differs from a downstream one in its scheduler, its ITP time stamps, its framer
and the direction of its link management and power management. The downstream ports differ from one another only
in constants (their endpoint number and their first slot), so port 1 stands for all of them.

Configuration
=============

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Setting
     - Value and reason
   * - Sources
     - The files of ``rtl/lnh_small.f`` or ``rtl/lnh_large.f``, expanded with ``-F`` rules (paths relative to
       the list, nested lists followed), and ``rtl/common/lnh_fakeram_stubs.sv``. A unit is read from the
       list of its build.
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, with ``SYNTHESIS``, ``LNH_NO_SVA`` and ``LNH_FAKERAM`` defined.
   * - ``SYNTH_ARGS``
     - ``-noabc``. The flow maps the logic with its own abc step after the generic synthesis.
   * - ``ADDER_MAP_FILE``
     - Empty, so that abc maps adders together with the surrounding logic instead of onto fixed full and half
       adder cells.
   * - Macros
     - ``fakeram7_256x32``, ``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64`` in
       ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. ``MACRO_PLACE_HALO = 2 2`` and ``GDS_ALLOW_EMPTY = fake.*``
       because the macros have no layout.
   * - Corners
     - ``CORNER = WC`` for synthesis and ``CORNERS = WC BC`` for timing.
   * - Floorplan
     - ``CORE_UTILIZATION = 40`` and ``PLACE_DENSITY = 0.60``. Both can be overridden on the command line.
   * - ``TMPDIR``
     - ``/tmp``, because abc inside Yosys needs a writable temporary folder.

Unit hierarchy
--------------

In a hub run, ``SYNTH_CANONICALIZE_TCL`` points to ``lnh_units.tcl``, which sets ``keep_hierarchy`` on the
modules of the units below. Synthesis flattens everything else, so the netlist of a hub holds one module per unit
instance and the top module with the glue logic of ``lnh_hub``, ``lnh_port`` and ``lnh_buf``. OpenROAD reads the
netlist flat, and the name of every cell of a unit begins with the instance path of the unit followed by ``/``.
The timing script counts cells and registers by that prefix. Cells outside every unit are counted under the
top. A unit run has no kept modules, and its table has one line.

- Link units of every port: ``lnh_rx_deframer``, ``lnh_rx_ack``, ``lnh_tx_replay`` (with ``lnh_tx_credit`` and
  ``lnh_tx_hdr_buf``), ``lnh_tx_framer``,
  ``lnh_tx_itp_patch``, ``lnh_lmp``, ``lnh_lpm`` and ``lnh_sched``.
- Pool: ``lnh_buf_writer``, ``lnh_buf_reader``, ``lnh_buf_bank``, ``lnh_buf_hstore`` and ``lnh_buf_slots``.
- ``lnh_router``, ``lnh_itp`` and ``lnh_hubctl`` (with its counters, mailbox and ``lnh_hubctl_lmp``).

Logic is not optimized across the ports of a kept unit. Constant inputs are not propagated into it, and logic
behind outputs that the hub leaves open stays in the netlist. The small hub has 426,101 cells this way. The last
flat run had 301,107 on older RTL, so the cost of the hierarchy is not known exactly. Synthesis of the small hub
took about 14 minutes on two cores with the hierarchy, against 43 minutes on three cores flat on older RTL. The
hierarchy also leaves the synchronized reset on one net to every unit, which is handled under Exceptions.

Memories
--------

An array of more than 4,096 bits must not reach Yosys as a memory, because the flow refuses it
(``SYNTH_MEMORY_MAX_BITS``). With ``LNH_FAKERAM`` defined, ``lnh_ram_1p`` builds such an array from
``fakeram7_256x32`` macros and ``lnh_ram_1r1w`` from the ``fakeregfile`` macros. Smaller arrays stay as
flip-flops. The stub file gives the macro ports to the front end, and the Liberty views replace them in
synthesis.

Constraints
===========

``lnh.sdc`` defines the clock ``clk_i`` with a period of 2,220 ps and gives every other port a separate minimum
and maximum delay. The delays assume that every port meets a register of a neighbouring block on the same clock,
which does not hold at every port of a unit (see Paths between units).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constraint
     - Maximum
     - Minimum
   * - Input delay, every input but ``clk_i``
     - 444 ps (20% of the period)
     - 30 ps
   * - Output delay, every output
     - 444 ps (20% of the period)
     - -20 ps (external hold of 20 ps)
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
     -
   * - Output load
     - 4.0 fF
     -

A unit run (``make pnr-unit`` and ``make synth-unit``) times the minimum delay of its inputs from the clock at
one of its own registers instead of the clock port (``set_input_delay -reference_pin``), with the same 30 ps.
Inside the hub, the inputs of a unit are launched by registers of other units on the same clock tree, so their
data changes one clock latency and one clock-to-output after the edge. Timed from the clock port, every flop
that takes an input without logic in between would need hold buffers for the whole clock latency of the unit,
which the hub does not need. In ``lnh_lmp`` these are the 96 flops of ``up_o``, fed in the hub from registers of
``lnh_router``, and the 96 flops of the controller's words, fed from ``lnh_hubctl_lmp``. Their hold repair needed
393 buffers, more than the flow allows for a unit of that size, so clock tree synthesis
stopped. The hubs time their ports from ``clk_i``, and the inputs of a unit that come straight from a hub port
(``link_i``, for example) meet the port's 30 ps from the clock port only in a hub run. The maximum delays are
unchanged.

The reset input ``rst_ni`` has the same input delays as the other inputs. In the hubs it only drives the
reset synchronizer, and the synchronized reset drives every other register. In a unit, ``rst_ni`` drives every
register directly.

Corners
-------

.. list-table::
   :header-rows: 1
   :widths: 14 26 20 20 20

   * - Corner
     - Libraries
     - Voltage
     - Temperature
     - Checks
   * - WC
     - SS, RVT, NLDM
     - 0.63 V
     - 100 °C
     - setup (synthesis and layout), hold (layout)
   * - BC
     - FF, RVT, NLDM
     - 0.77 V
     - 25 °C
     - setup (synthesis and layout), hold (layout)

Exceptions
----------

There are no false paths, multicycle paths or clock groups. The following exceptions apply.

- Before placement, recovery and removal checks are turned off, so only data pins are timed. The reset nets
  have no buffer tree until placement, and a single driver on thousands of reset pins would report slack that
  says nothing about the laid-out design. ``lnh.sdc`` turns the checks off when no instance is placed. The flow
  writes its own SDC after synthesis, which does not keep this tool setting, so ``PRE_FLOORPLAN_TCL`` turns the
  checks off again for the floorplan step. From placement on, the reset pins are timed at both corners.
- In a unit run the minimum input delays are referred to a register clock pin of the unit, as described under
  Constraints.
- In synthesis timing of a hub, the timing arcs of the two flip-flops of the reset synchronizer
  (``u_hub.u_rst_sync``) are disabled, so the synchronized reset is ideal. It leaves the synchronizer on one net
  that reaches every unit, because each unit is a module of its own, and that net has no buffer tree until
  placement. In the netlist of ``make synth BUILD=small`` on the RTL of release 1.0 it has 8,464 loads, counted
  on the net by hand in OpenROAD (``u_hub.g_port[0].u_port.rst_ni``, driven by an inverter after ``rst_no``).
  Timed as it was, on earlier RTL with 8,409 loads, it gave a setup slack of -44,970.6 ps at WC on a path of four
  cells into a pool reader, and a false path from the synchronizer alone was not enough, because the transition
  of the net still spread into every gate that it shares with data (392.3 ps at WC). That timing has not been
  repeated. The summary names the exception in an ``ideal-reset`` line. ``make pnr`` times the reset with the
  rest.
- The fakeram macros have a single timing view, which is read at both corners. Paths through a macro are
  therefore not scaled between WC and BC.
- Synthesis timing uses ideal clocks and no wire parasitics, so it is optimistic. Only ``make pnr`` gives
  sign-off figures, from parasitics extracted after detailed routing and with propagated clocks.
- The FF library of the platform reports missing timing arcs for some XOR, XNOR and half-adder cells when it is
  matched to the SS library (STA-1111 warnings). BC figures on paths through these cells are less certain.

Paths between units
-------------------

A unit layout times each of its ports against the fixed 444 ps of ``lnh.sdc`` outside the unit, and no unit
layout contains a path that runs through two units, so every unit can pass its layout with its own share while the
hub path through it is longer than 2.22 ns. Such paths are timed after placement only by ``make place``
(see Hub placement below). The budget holds
where a port meets a register in the neighbouring unit. It does not hold where an output of a unit depends on one
of its inputs in the same cycle, because a path through that output then carries logic of three units.

``make unit-paths [BUILD=small|large]`` lists these dependencies for every unit that a hub keeps as a module. The
script ``syn/lnh_unit_paths.tcl`` reads the hub in Yosys with the RAM macros of synthesis, flattens each unit,
maps its remaining arrays to flip-flops and follows the input cone of every output through combinational cells
to the unit's inputs. A RAM macro is taken as clocked. The search is structural and runs before optimization, so
it can list a dependency that synthesis removes. It gives the same rows for both builds, listed below, with the
per-port rows holding for every port unless one is named. The last column names the runs whose worst path goes
through the row.

.. list-table::
   :header-rows: 1
   :widths: 18 20 36 26

   * - Unit
     - Output
     - Inputs in its cone
     - Worst path of a run
   * - ``lnh_buf_bank``
     - ``grant_o``
     - ``addr_i``, ``ahead_i``, ``req_i``
     - ``make pnr-unit UNIT=lnh_buf_bank`` at WC, ``addr_i`` to ``grant_o`` (15 cells, 146.0 ps of slack), and
       ``make pnr-unit UNIT=lnh_buf_bank BUILD=large`` at WC, the same (17 cells, 25.4 ps)
   * - ``lnh_buf_bank``
     - ``late_o``
     - ``addr_i``, ``ahead_i``
     -
   * - ``lnh_buf_reader``
     - ``rd_req_ready_o``
     - ``down_i``, ``rd_abort_i``, ``rd_req_i``, ``rd_req_valid_i``
     -
   * - ``lnh_buf_reader``
     - ``start_o``
     - ``down_i``, ``hint_valid_i``, ``rd_abort_i``, ``rd_req_valid_i``
     - ``make synth-unit UNIT=lnh_buf_reader``, ``rd_req_valid_i`` to ``start_o`` (6 cells)
   * - ``lnh_buf_reader``
     - ``start_slot_o``
     - ``down_i``, ``hint_slot_i``, ``rd_abort_i``, ``rd_req_i``, ``rd_req_valid_i``
     -
   * - ``lnh_buf_slots``
     - ``slot_stat_o``
     - ``fill_slot_i``, ``fill_valid_i``
     - ``make synth-unit UNIT=lnh_buf_slots BUILD=large`` (7 cells) and ``make pnr-unit UNIT=lnh_buf_slots
       BUILD=large`` (8 cells), ``fill_slot_i`` to ``slot_stat_o``
   * - ``lnh_hubctl``
     - ``lmp_rx_ready_o``
     - ``lmp_rx_valid_i``
     - ``make pnr-unit UNIT=lnh_hubctl`` (10 cells) and ``make pnr-unit UNIT=lnh_hubctl BUILD=large`` (11 cells)
   * - ``lnh_itp``
     - ``itp_valid_o``
     - ``itp_valid_i``
     - ``make synth-unit UNIT=lnh_itp BUILD=large`` (3 cells) and ``make pnr-unit UNIT=lnh_itp BUILD=large``
       (4 cells)
   * - ``lnh_lmp``
     - ``config_done_o``
     - ``link_reset_i``, ``rx_i``, ``rx_valid_i``, and at port 0 ``link_reset_i``, ``rx_traffic_i``,
       ``tx_ack_i``
     -
   * - ``lnh_router``
     - ``ret_ready_o``
     - ``ret_valid_i``
     - ``make pnr-unit UNIT=lnh_router BUILD=large`` (9 cells)
   * - ``lnh_rx_ack``
     - ``ack_valid_o``, ``crd_valid_o``
     - ``u0_entry_i``
     -
   * - ``lnh_sched``
     - ``pkt_valid_o``
     - ``gate_i``, ``link_state_i``
     -
   * - ``lnh_sched``
     - ``lmp_ready_o``, and ``itp_ready_o`` at ports 1 and up
     - ``config_done_i``, ``credit_i``, ``flush_i``, ``gate_i``, ``link_state_i``, ``lmp_valid_i``, ``speed_i``,
       ``type2_wait_i``, and ``itp_valid_i`` at ports 1 and up
     - ``make pnr-unit UNIT=lnh_sched``, ``speed_i`` to ``lmp_ready_o`` (9 cells), and ``make pnr-unit
       UNIT=lnh_port PORT_CONFIG=downstream``, ``link_i`` to ``itp_ready_o`` (11 cells)
   * - ``lnh_tx_framer``
     - ``hdr_sent_o``, ``pm_sent_o``
     - ``sym_ready_i``
     -
   * - ``lnh_tx_itp_patch``
     - ``sym_o``
     - ``sym_i``
     -
   * - ``lnh_tx_replay``
     - ``credit_o``
     - ``speed_i``
     -
   * - ``lnh_tx_replay``
     - ``pkt_ready_o``
     - ``pkt_i``, ``speed_i``
     -

The worst path of the large hub in ``make synth BUILD=large`` runs between pool units, from the read pointer of
port 0's ``lnh_buf_writer`` line queue through its bank request, the bank arbiter of ``lnh_buf_bank`` and its
grant to the ``fill_q`` of port 0's reader (43 cells, 312.9 ps of slack at WC), so no layout contains it. In the
small hub the worst path lies inside port 0's deframer. On the RTL of release 1.0 the worst internal path of the
small hub ran from the line pointer of one reader to the ``fill_q`` of another (32 cells). These figures are taken
before placement, with ideal clocks and no wire parasitics.

Hub placement
-------------

``make place [BUILD=small|large]`` takes a hub through the flow of ``make pnr`` to the end of detailed placement,
with the config and SDC of every other run, and times it at both corners with wire parasitics estimated from the
placement (``syn/lnh_sta.tcl``, stage ``place``). The clock is still ideal, because no clock tree has been built,
so the run checks setup and recovery and leaves hold to a routed layout. Global placement is driven by wire length
only (``GPL_TIMING_DRIVEN=0``, ``GPL_ROUTABILITY_DRIVEN=0``), because the timing- and routability-driven mode took
28 minutes for ``lnh_buf`` alone, a quarter of the small hub. The reset leaves the synchronizer on the net that
the flow buffers during placement, so its tree is timed here too. Besides the worst paths, the summary searches
the 2,000 worst endpoints of each path group for paths that run through more than one kept unit or through the
glue logic, and names the worst of them with the units it crosses.

``make place BUILD=small`` was run on the present RTL, on a shared machine beside unit layouts and test runs.
Synthesis took 18 minutes with at most 2.6 GB, and the floorplan and placement with their timing 63 minutes with
at most 4.4 GB. It fails setup and recovery at WC.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Check of ``make place BUILD=small``
     - Slack (ps)
     - Path
   * - WC setup, every path
     - -206.0
     - From the hub port ``up_link_i`` through the glue logic of ``lnh_hub`` into the read stage of port 0's
       ``lnh_tx_framer`` (``held_seq_q``, 30 cells, 444 ps of it the input delay and about 300 ps three wire
       buffers that carry the link state across the die). The framer's ``held_q``, ``rd_req_o`` and
       ``issue_seq_q`` registers follow at -192 to -182 ps.
   * - WC setup, register to register
     - -204.4
     - From the reset synchronizer to ``back_ptr_q`` of port 0's ``lnh_buf_reader``, which the reset clears
       synchronously (25 cells, 24 of them buffers of the reset net).
   * - WC recovery, the reset tree
     - -174.0
     - From the reset synchronizer to the staging FIFO of the pool writer of port 4 (24 buffers in a chain).
   * - BC setup, every path
     - 613.9
     - The reset net into ``back_ptr_q`` of port 0's reader (24 cells).

Of the 4,000 worst endpoints at WC, 3,707 end a path that crosses units. The hub has 452,771 cells after
placement, 60,884 registers and 18 macros. The run before the pool took its port down from a register failed at
-235.2 ps, from ``up_link_i`` through port 0's pool reader into the slot state, with recovery met by 50.1 ps,
and that path no longer appears. Its worst path between registers, -35.3 ps, ran from a pool writer's line
queue through its bank request and the bank arbiter's grant into another port's reader (``fill_q``). It is not
among the 20 worst endpoints of the present run, whose slack below them was not read. No register was added on
it, because a registered grant or bank request costs the writers and readers a cycle of every bank access.

Both failing paths of the present run want a change of the RTL. The link state of every hub port can be
registered once in ``lnh_hub`` before it fans out, at the cost of a cycle in every reaction to the LTSSM, and the
synchronized reset wants either a tree built for it in the flow or a local copy of the reset in each unit. The
flow buffers the reset net (8,464 loads) for wire length only, as a chain, so the reset's arrival varies from
run to run with the placement.

``make place BUILD=large`` was run once on the present RTL, beside the gate-level build and a run of ``make ci``.
The floorplan, placement and timing took 98 minutes with at most 7.2 GB. It fails setup at WC by 1,193.8 ps on
the path from the read pointer of port 0's pool writer's line queue through its bank request, the arbiter of bank
1 and its grant to the ``fill_q`` of port 0's reader (52 cells), the path that ``make synth BUILD=large`` gives
312.9 ps before placement. The readers' ``fill_q`` registers are the 20 worst endpoints. Its reset tree meets
recovery with 11.8 ps at WC, and BC setup has 536.3 ps to spare. The hub has 785,995 cells after placement,
99,996 registers and 36 macros. The path wants the bank request or the grant registered, which costs the
writers and readers a cycle of every bank access, and that change has not been made.

``make pnr-unit UNIT=lnh_buf`` (the pool as one block, small build) was started once. It reached detailed
routing after 2 hours 50 minutes on a shared machine (global placement 36 minutes, global routing 58) and used
16 GB a tenth of the way through the first routing pass, 53 minutes later, when the machine ran out of memory and
the run was stopped. The pool has no layout as one
block.

Results
=======

The figures below come from one run of each target named in the tables. Synthesis slack is the worst setup
slack at the named corner before placement, with ideal clocks and no wire parasitics. The internal figure is the
worst path between two registers. Registers are the edge-triggered cells that OpenSTA finds, so they include the
fakeram macros.

Hubs
----

Both hubs were synthesized with the hierarchy described under Unit hierarchy, on the present RTL, on a shared
machine beside unit layouts and test runs. The small hub took 18 minutes with at most 2.6 GB and the large hub
32 minutes with at most 4.2 GB, timing included, on four cores each.

.. list-table::
   :header-rows: 1
   :widths: 22 11 10 8 11 11 13 14

   * - Target
     - Cells
     - Registers
     - Macros
     - WC slack (ps)
     - BC slack (ps)
     - WC internal (ps)
     - BC internal (ps)
   * - ``make synth BUILD=small``
     - 426,101
     - 61,250
     - 18
     - 312.2
     - 1,163.3
     - 312.2
     - 1,304.7
   * - ``make synth BUILD=large``
     - 734,552
     - 100,507
     - 36
     - 312.9
     - 1,145.3
     - 312.9
     - 1,309.4

The worst path between registers of the small hub runs inside port 0's deframer at both corners, from its
``index_q`` register to another of its registers (37 cells at WC). In the large hub it runs from the read
pointer of port 0's pool writer's line queue, through its bank request and the bank arbiter, to the ``fill_q`` of
port 0's reader (43 cells), a path between units. At BC the worst path of both hubs is a port path from
``ds_link_i`` to ``ds_link_req_o`` (8 cells).

The unit tables below were written by ``syn/lnh_units_fold.py`` from the ``lnh_units_synth.txt`` of each run,
which the timing script counts in the netlist (``python3 syn/lnh_units_fold.py <reports>/lnh_units_synth.txt``).
The script puts the instances that differ only in their index into one row, keeps port 0 apart because it is
the upstream port, and fails unless the rows add up to the total line of the file. The row named after the hub
counts the cells outside every kept unit, which is the glue logic of ``lnh_hub``, ``lnh_port`` and ``lnh_buf``.
Registers include the fakeram macros, nine in each bank.

The unit table of ``make synth BUILD=small``:

.. list-table::
   :header-rows: 1
   :widths: 40 9 15 14 11 11

   * - Instance
     - Count
     - Cells each
     - Registers each
     - Cells
     - Registers
   * - ``u_hub.g_port[0].u_port.u_deframer``
     - 1
     - 17,572
     - 1,053
     - 17,572
     - 1,053
   * - ``u_hub.g_port[0].u_port.u_framer``
     - 1
     - 12,444
     - 930
     - 12,444
     - 930
   * - ``u_hub.g_port[0].u_port.u_itp_patch``
     - 1
     - 1,296
     - 55
     - 1,296
     - 55
   * - ``u_hub.g_port[0].u_port.u_lmp``
     - 1
     - 1,288
     - 297
     - 1,288
     - 297
   * - ``u_hub.g_port[0].u_port.u_lpm``
     - 1
     - 513
     - 59
     - 513
     - 59
   * - ``u_hub.g_port[0].u_port.u_rx_ack``
     - 1
     - 3,038
     - 692
     - 3,038
     - 692
   * - ``u_hub.g_port[0].u_port.u_sched``
     - 1
     - 6,061
     - 919
     - 6,061
     - 919
   * - ``u_hub.g_port[0].u_port.u_tx_replay``
     - 1
     - 20,206
     - 3,451
     - 20,206
     - 3,451
   * - ``u_hub.g_port[1-4].u_port.u_deframer``
     - 4
     - 9,307 to 9,765
     - 820
     - 38,128
     - 3,280
   * - ``u_hub.g_port[1-4].u_port.u_framer``
     - 4
     - 7,909 to 8,145
     - 694
     - 32,075
     - 2,776
   * - ``u_hub.g_port[1-4].u_port.u_itp_patch``
     - 4
     - 1,024
     - 55
     - 4,096
     - 220
   * - ``u_hub.g_port[1-4].u_port.u_lmp``
     - 4
     - 1,224
     - 289
     - 4,896
     - 1,156
   * - ``u_hub.g_port[1-4].u_port.u_lpm``
     - 4
     - 534
     - 62
     - 2,136
     - 248
   * - ``u_hub.g_port[1-4].u_port.u_rx_ack``
     - 4
     - 3,073 to 3,204
     - 693 to 697
     - 12,635
     - 2,782
   * - ``u_hub.g_port[1-4].u_port.u_sched``
     - 4
     - 3,406 to 3,427
     - 561
     - 13,649
     - 2,244
   * - ``u_hub.g_port[1-4].u_port.u_tx_replay``
     - 4
     - 11,457 to 11,532
     - 1,954
     - 45,913
     - 7,816
   * - ``u_hub.u_buf.g_bank[0-1].u_bank``
     - 2
     - 10,399 to 10,743
     - 1,453
     - 21,142
     - 2,906
   * - ``u_hub.u_buf.g_reader[0-5].u_reader``
     - 6
     - 7,466 to 10,034
     - 1,040 to 1,377
     - 47,468
     - 6,577
   * - ``u_hub.u_buf.g_writer[0-5].u_writer``
     - 6
     - 10,937 to 14,294
     - 2,144 to 2,713
     - 69,784
     - 13,433
   * - ``u_hub.u_buf.u_hstore``
     - 1
     - 14,354
     - 2,588
     - 14,354
     - 2,588
   * - ``u_hub.u_buf.u_slots``
     - 1
     - 3,966
     - 400
     - 3,966
     - 400
   * - ``u_hub.u_hubctl``
     - 1
     - 18,682
     - 3,007
     - 18,682
     - 3,007
   * - ``u_hub.u_itp``
     - 1
     - 744
     - 173
     - 744
     - 173
   * - ``u_hub.u_router``
     - 1
     - 10,718
     - 2,087
     - 10,718
     - 2,087
   * - ``lnh_hub_small``
     - 1
     - 23,297
     - 2,101
     - 23,297
     - 2,101
   * - total
     -
     -
     -
     - 426,101
     - 61,250

The unit table of ``make synth BUILD=large``:

.. list-table::
   :header-rows: 1
   :widths: 40 9 15 14 11 11

   * - Instance
     - Count
     - Cells each
     - Registers each
     - Cells
     - Registers
   * - ``u_hub.g_port[0].u_port.u_deframer``
     - 1
     - 17,466
     - 1,053
     - 17,466
     - 1,053
   * - ``u_hub.g_port[0].u_port.u_framer``
     - 1
     - 12,310
     - 930
     - 12,310
     - 930
   * - ``u_hub.g_port[0].u_port.u_itp_patch``
     - 1
     - 1,280
     - 55
     - 1,280
     - 55
   * - ``u_hub.g_port[0].u_port.u_lmp``
     - 1
     - 1,288
     - 297
     - 1,288
     - 297
   * - ``u_hub.g_port[0].u_port.u_lpm``
     - 1
     - 548
     - 59
     - 548
     - 59
   * - ``u_hub.g_port[0].u_port.u_rx_ack``
     - 1
     - 4,487
     - 953
     - 4,487
     - 953
   * - ``u_hub.g_port[0].u_port.u_sched``
     - 1
     - 11,207
     - 1,571
     - 11,207
     - 1,571
   * - ``u_hub.g_port[0].u_port.u_tx_replay``
     - 1
     - 20,105
     - 3,451
     - 20,105
     - 3,451
   * - ``u_hub.g_port[1-7].u_port.u_deframer``
     - 7
     - 9,212 to 9,488
     - 820
     - 65,496
     - 5,740
   * - ``u_hub.g_port[1-7].u_port.u_framer``
     - 7
     - 7,897 to 8,044
     - 694
     - 55,804
     - 4,858
   * - ``u_hub.g_port[1-7].u_port.u_itp_patch``
     - 7
     - 1,038
     - 55
     - 7,266
     - 385
   * - ``u_hub.g_port[1-7].u_port.u_lmp``
     - 7
     - 1,224
     - 289
     - 8,568
     - 2,023
   * - ``u_hub.g_port[1-7].u_port.u_lpm``
     - 7
     - 559
     - 62
     - 3,913
     - 434
   * - ``u_hub.g_port[1-7].u_port.u_rx_ack``
     - 7
     - 3,051 to 3,196
     - 693 to 701
     - 21,578
     - 4,877
   * - ``u_hub.g_port[1-7].u_port.u_sched``
     - 7
     - 4,109 to 4,125
     - 624
     - 28,798
     - 4,368
   * - ``u_hub.g_port[1-7].u_port.u_tx_replay``
     - 7
     - 11,374 to 11,797
     - 1,954
     - 80,666
     - 13,678
   * - ``u_hub.u_buf.g_bank[0-3].u_bank``
     - 4
     - 12,160 to 12,948
     - 1,455
     - 50,184
     - 5,820
   * - ``u_hub.u_buf.g_reader[0-8].u_reader``
     - 9
     - 11,028 to 15,189
     - 1,313 to 1,926
     - 104,201
     - 12,430
   * - ``u_hub.u_buf.g_writer[0-8].u_writer``
     - 9
     - 12,558 to 17,402
     - 2,433 to 3,286
     - 120,286
     - 22,750
   * - ``u_hub.u_buf.u_hstore``
     - 1
     - 21,952
     - 4,088
     - 21,952
     - 4,088
   * - ``u_hub.u_buf.u_slots``
     - 1
     - 7,301
     - 675
     - 7,301
     - 675
   * - ``u_hub.u_hubctl``
     - 1
     - 24,911
     - 3,862
     - 24,911
     - 3,862
   * - ``u_hub.u_itp``
     - 1
     - 798
     - 182
     - 798
     - 182
   * - ``u_hub.u_router``
     - 1
     - 14,873
     - 2,851
     - 14,873
     - 2,851
   * - ``lnh_hub_large``
     - 1
     - 49,266
     - 3,117
     - 49,266
     - 3,117
   * - total
     -
     -
     -
     - 734,552
     - 100,507

Units
-----

The two runs of ``lnh_port`` were made on the RTL before SECDED was added to the Tx header buffer, 3.5 and 2.3
minutes on two cores. The run of ``lnh_tx_replay`` was made on the present RTL, with the header buffer in
``lnh_tx_hdr_buf``, in under a minute with ``SYN_CORES=2``. Its worst internal path runs from the buffer's read
register through the SECDED decoder to the read-error stop of ``u_hdr_buf``. The same target before that split
gave 11,411 cells, 1,949 registers, and 989.4 ps (WC), 1,244.1 ps (BC) and 1,287.5 ps (WC internal) of setup
slack, with the worst internal path ending at ``ecc_uncorr_o``. On the RTL before SECDED it gave 9,201 cells,
1,757 registers, and 1,116.0 ps (WC), 1,226.4 ps (BC) and 1,481.3 ps (WC internal) of setup slack. The other unit
runs were made on earlier RTL and have not been repeated. Those of ``lnh_rx_ack``,
``lnh_router``, ``lnh_sched``, ``lnh_buf``, ``lnh_rx_deframer`` and ``lnh_tx_framer`` were made before ITP
multicast, link management, power management and the pool's bank arbiter were added, so the figures of
``lnh_router``, ``lnh_sched``, ``lnh_buf`` and ``lnh_tx_framer`` describe an earlier version
of those units. The runs of ``lnh_hubctl``, ``lnh_hubctl_lmp``, ``lnh_itp`` and ``lnh_tx_itp_patch`` were made
later, with the flat synthesis of the small hub that preceded the present one (301,107 cells and 51,938
registers, on the RTL before the pool writer's window).

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 12 12 24

   * - Target
     - Cells
     - Registers
     - WC slack (ps)
     - BC slack (ps)
     - WC internal slack (ps)
   * - ``make synth-unit UNIT=lnh_rx_ack``
     - 3,009
     - 689
     - 1,171.4
     - 1,254.8
     - 1,660.0
   * - ``make synth-unit UNIT=lnh_tx_replay``
     - 11,364
     - 1,952
     - 982.4
     - 1,248.6
     - 1,274.4
   * - ``make synth-unit UNIT=lnh_router``
     - 9,086
     - 1,864
     - 1,405.5
     - 1,595.8
     - 1,638.6
   * - ``make synth-unit UNIT=lnh_sched``
     - 5,235
     - 789
     - 1,131.4
     - 1,458.4
     - not reported
   * - ``make synth-unit UNIT=lnh_buf``
     - 108,059
     - 18,493
     - 1,205.2
     - 1,503.9
     - 1,284.7
   * - ``make synth-unit UNIT=lnh_rx_deframer``
     - 6,858
     - 845
     - 1,306.3
     - 1,549.7
     - 1,327.0
   * - ``make synth-unit UNIT=lnh_tx_framer``
     - 4,468
     - 581
     - 1,244.1
     - 1,520.8
     - 1,476.3
   * - ``make synth-unit UNIT=lnh_hubctl``
     - 18,179
     - 2,963
     - 870.0
     - 1,105.6
     - 1,450.8
   * - ``make synth-unit UNIT=lnh_hubctl_lmp``
     - 5,506
     - 988
     - 943.8
     - 1,144.3
     - 1,706.9
   * - ``make synth-unit UNIT=lnh_itp``
     - 763
     - 173
     - 1,145.9
     - 1,242.2
     - 1,672.8
   * - ``make synth-unit UNIT=lnh_tx_itp_patch``
     - 917
     - 79
     - 1,160.7
     - 1,250.9
     - 1,637.9
   * - ``make synth-unit UNIT=lnh_port PORT_CONFIG=upstream``
     - 32,523
     - 5,463
     - 932.8
     - 1,139.9
     - 1,353.4
   * - ``make synth-unit UNIT=lnh_port PORT_CONFIG=downstream``
     - 29,657
     - 4,873
     - 919.2
     - 1,131.1
     - 1,244.4
   * - ``make synth-unit UNIT=lnh_buf_reader``
     - 7,281
     - 1,019
     - 965.6
     - 1,158.5
     - 1,405.2
   * - ``make synth-unit UNIT=lnh_itp BUILD=large``
     - 765
     - 182
     - 1,179.8
     - 1,258.6
     - 1,638.9
   * - ``make synth-unit UNIT=lnh_buf_slots BUILD=large``
     - 7,264
     - 675
     - 1,019.6
     - 1,185.5
     - 1,727.4

A run of ``lnh_port`` is flat, because only hub runs keep units as modules. The netlist of the upstream
configuration holds the slot time stamps of ``g_stamp``, and that of the downstream configuration does not. The
worst setup path of both is a port path, from ``link_i`` to ``evt_o`` (8 cells) upstream and to ``itp_ready_o``
(10 cells) downstream. The worst internal path at WC runs in the scheduler from ``inflight_q`` to ``hs_req_o``
(15 cells) upstream and in the deframer from ``buf_q`` to ``ev_count_q`` (18 cells) downstream.

The run of ``lnh_buf_reader`` is on the present RTL, in which the reader checks only the codewords that hold
bytes of the DPP. The same target on the RTL just before that change gave 7,277 cells, 1,007 registers and
1,056.6 ps (WC), 1,199.9 ps (BC) and 1,436.8 ps (WC internal). In both runs the worst setup path is the port
path from ``rd_req_valid_i`` to ``start_o``, which the change does not touch (5 cells before, 6 after), and the
worst internal path starts at ``end_q``. The twelve added registers are the codeword flags of the three line
buffers.

The two runs with ``BUILD=large`` are on the present RTL, each under a minute, and check that the large
parameters reach the unit. The netlist of ``lnh_itp`` has eight-bit ``itp_valid_o``, ``itp_ready_i`` and
``config_done_i`` and 182 registers, as ``u_hub.u_itp`` has in the large hub. That of ``lnh_buf_slots`` has 9
endpoints, 27 slots and 18 release inputs on its ports (``fill_slot_i`` of 45 bits, ``slot_free_o`` of 27 and
``rel_valid_i`` of 18). Its 675 registers differ from the 625 of ``u_hub.u_buf.u_slots`` in the large hub, which
was synthesized on the RTL of release 1.0, before Gen 2x2 changed the slot layout of the pool. The worst setup
path of both runs is a combinational path from an input to an output (see Paths between units).

Layout
------

``make pnr-unit`` gives the figures below after detailed routing, with parasitics extracted from the routed
design and propagated clocks. Each run ended with every net routed, no router DRC violation and positive setup
and hold slack at both corners. The first table gives the worst slack over all paths, port paths included. The
cell counts include the tap, filler and buffer cells that the flow adds, and the registers of ``lnh_buf_bank``
include its nine macros.

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 12 12 12 12

   * - Target
     - Cells
     - Registers
     - WC setup (ps)
     - BC setup (ps)
     - WC hold (ps)
     - BC hold (ps)
   * - ``make pnr-unit UNIT=lnh_rx_deframer``
     - 23,965
     - 803
     - 223.0
     - 1,304.6
     - 38.2
     - 30.8
   * - ``make pnr-unit UNIT=lnh_rx_ack``
     - 9,100
     - 692
     - 1,001.3
     - 1,189.6
     - 35.7
     - 27.1
   * - ``make pnr-unit UNIT=lnh_tx_replay``
     - 29,665
     - 1,949
     - 734.8
     - 1,123.9
     - 25.3
     - 23.9
   * - ``make pnr-unit UNIT=lnh_tx_framer``
     - 13,522
     - 665
     - 989.5
     - 1,164.4
     - 23.2
     - 27.1
   * - ``make pnr-unit UNIT=lnh_lpm``
     - 1,640
     - 62
     - 1,118.4
     - 1,481.4
     - 36.1
     - 32.1
   * - ``make pnr-unit UNIT=lnh_lmp``
     - 4,374
     - 297
     - 924.8
     - 1,140.7
     - 43.0
     - 35.2
   * - ``make pnr-unit UNIT=lnh_tx_itp_patch``
     - 2,696
     - 79
     - 988.5
     - 1,191.8
     - 22.6
     - 24.4
   * - ``make pnr-unit UNIT=lnh_router``
     - 28,827
     - 2,087
     - 864.8
     - 1,105.0
     - 18.4
     - 20.0
   * - ``make pnr-unit UNIT=lnh_sched``
     - 16,424
     - 913
     - 500.3
     - 919.3
     - 33.8
     - 30.4
   * - ``make pnr-unit UNIT=lnh_itp``
     - 2,716
     - 173
     - 1,003.1
     - 1,177.1
     - 42.8
     - 31.7
   * - ``make pnr-unit UNIT=lnh_buf_writer``
     - 25,717
     - 1,861
     - 763.7
     - 1,256.6
     - 21.4
     - 22.8
   * - ``make pnr-unit UNIT=lnh_buf_reader``
     - 21,243
     - 1,041
     - 536.2
     - 960.5
     - 28.6
     - 24.1
   * - ``make pnr-unit UNIT=lnh_buf_bank``
     - 40,482
     - 1,453
     - 146.0
     - 760.5
     - 67.1
     - 0.9
   * - ``make pnr-unit UNIT=lnh_buf_hstore``
     - 37,283
     - 2,588
     - 798.4
     - 1,261.2
     - 36.0
     - 28.8
   * - ``make pnr-unit UNIT=lnh_buf_slots``
     - 11,847
     - 400
     - 825.4
     - 1,093.8
     - 22.9
     - 23.8
   * - ``make pnr-unit UNIT=lnh_hubctl``
     - 54,750
     - 3,007
     - 541.3
     - 957.3
     - 16.8
     - 19.2
   * - ``make pnr-unit UNIT=lnh_port PORT_CONFIG=upstream``
     - 120,919
     - 7,180
     - 208.6
     - 967.2
     - 21.1
     - 23.1
   * - ``make pnr-unit UNIT=lnh_port PORT_CONFIG=downstream``
     - 93,011
     - 5,075
     - 121.6
     - 761.1
     - 13.1
     - 15.5
   * - ``make pnr-unit UNIT=lnh_hubctl_lmp``
     - 16,994
     - 998
     - 477.6
     - 907.0
     - 27.3
     - 28.1
   * - ``make pnr-unit UNIT=lnh_itp BUILD=large``
     - 2,843
     - 182
     - 905.7
     - 1,143.8
     - 15.0
     - 19.6
   * - ``make pnr-unit UNIT=lnh_router BUILD=large``
     - 40,758
     - 2,851
     - 687.4
     - 1,013.4
     - 31.3
     - 31.6
   * - ``make pnr-unit UNIT=lnh_buf_slots BUILD=large``
     - 20,311
     - 675
     - 828.9
     - 1,091.1
     - 29.0
     - 27.8
   * - ``make pnr-unit UNIT=lnh_hubctl_lmp BUILD=large``
     - 20,792
     - 1,061
     - 438.7
     - 904.9
     - 22.6
     - 25.5
   * - ``make pnr-unit UNIT=lnh_hubctl BUILD=large``
     - 72,100
     - 3,862
     - 517.7
     - 941.5
     - 21.0
     - 19.9
   * - ``make pnr-unit UNIT=lnh_buf_bank BUILD=large``
     - 47,419
     - 1,455
     - 25.4
     - 701.8
     - 35.5
     - 8.4
   * - ``make pnr-unit UNIT=lnh_buf_reader BUILD=large``
     - 40,848
     - 1,926
     - 376.0
     - 869.3
     - 15.8
     - 20.0
   * - ``make pnr-unit UNIT=lnh_buf_writer BUILD=large``
     - 45,605
     - 3,286
     - 592.0
     - 1,182.2
     - 23.6
     - 23.6
   * - ``make pnr-unit UNIT=lnh_sched BUILD=large``
     - 28,672
     - 1,562
     - 487.4
     - 933.4
     - 34.0
     - 28.4
   * - ``make pnr-unit UNIT=lnh_buf_hstore BUILD=large``
     - 56,378
     - 4,088
     - 710.1
     - 1,227.9
     - 37.2
     - 34.7
   * - ``make pnr-unit UNIT=lnh_rx_ack BUILD=large``
     - 12,501
     - 953
     - 925.9
     - 1,152.7
     - 33.6
     - 31.1
   * - ``make pnr-unit UNIT=lnh_port PORT_CONFIG=upstream BUILD=large``
     - 142,897
     - 8,141
     - 220.2
     - 954.2
     - 9.2
     - 14.1
   * - ``make pnr-unit UNIT=lnh_port PORT_CONFIG=downstream BUILD=large``
     - 94,531
     - 5,142
     - 168.6
     - 760.1
     - 20.8
     - 21.4

The second table gives the RTL of each run, its wall time on the shared machine, and the worst slack between
two registers, as far as the summary of the run was kept. "Present" means that the unit's own sources and the
package fields that it reads are those of the present RTL, "1.0" that they are those of release 1.0 and have
changed since, and "earlier" that they are of a later tree than release 1.0 and have changed since. The units
marked 1.0 or earlier are laid out on the present RTL inside every run of ``lnh_port``. The runs of
``lnh_buf_writer`` in both builds (port 0's queue of eight lines in the large build),
of ``lnh_buf_bank`` in the small build and of ``lnh_hubctl`` in the large build were stopped in global or detailed
routing and resumed from their last finished step, and their times are the sums of both parts.

.. list-table::
   :header-rows: 1
   :widths: 22 22 8 12 12 12 12

   * - Unit
     - RTL
     - Minutes
     - WC setup internal (ps)
     - BC setup internal (ps)
     - WC hold internal (ps)
     - BC hold internal (ps)
   * - ``lnh_rx_deframer``
     - earlier
     - 35.2
     - 223.0
     - 1,304.6
     - 88.7
     - 39.4
   * - ``lnh_rx_ack``
     - earlier
     - 10.1
     - 1,389.2
     - 1,851.5
     - 62.4
     - 27.8
   * - ``lnh_tx_replay``
     - 1.0
     - 42.2
     - 997.7
     - 1,649.9
     - 81.1
     - 36.3
   * - ``lnh_tx_framer``
     - 1.0
     - 12.4
     - 1,320.3
     - 1,814.9
     - 73.3
     - 35.1
   * - ``lnh_lpm``
     - present
     - 3.6
     - 1,475.4
     - 1,881.5
     - 85.9
     - 38.6
   * - ``lnh_lmp``
     - present
     - not kept
     - not kept
     - not kept
     - not kept
     - not kept
   * - ``lnh_tx_itp_patch``
     - present
     - not kept
     - not kept
     - not kept
     - not kept
     - not kept
   * - ``lnh_router``
     - present
     - 55.7
     - 1,142.4
     - 1,703.4
     - 86.5
     - 42.6
   * - ``lnh_sched``
     - earlier
     - 17.7
     - 1,178.3
     - 1,734.4
     - 88.4
     - 39.2
   * - ``lnh_itp``
     - present
     - not kept
     - not kept
     - not kept
     - not kept
     - not kept
   * - ``lnh_buf_writer``
     - present
     - 108.8
     - 876.9
     - 1,597.1
     - 84.7
     - 37.5
   * - ``lnh_buf_reader``
     - present
     - 25.4
     - 748.9
     - 1,524.7
     - 84.1
     - 38.3
   * - ``lnh_buf_bank``
     - present
     - 129.5
     - 799.7
     - 1,512.1
     - 87.0
     - 0.9
   * - ``lnh_buf_hstore``
     - present
     - 108.6
     - 1,083.2
     - 1,635.2
     - 95.2
     - 45.6
   * - ``lnh_buf_slots``
     - present
     - 12.9
     - 1,659.8
     - 1,962.1
     - 80.7
     - 36.5
   * - ``lnh_hubctl``
     - present
     - 123.3
     - 1,137.8
     - 1,701.2
     - 63.4
     - 28.4
   * - ``lnh_port`` (upstream)
     - present
     - 93
     - 208.6
     - 1,301.7
     - 61.0
     - 29.1
   * - ``lnh_port`` (downstream)
     - present
     - 66
     - 213.6
     - 1,296.7
     - 68.1
     - 28.9
   * - ``lnh_hubctl_lmp``
     - present
     - not kept
     - not kept
     - not kept
     - not kept
     - not kept
   * - ``lnh_itp`` (large)
     - present
     - 10.0
     - 1,610.8
     - 1,938.7
     - 67.7
     - 31.2
   * - ``lnh_router`` (large)
     - present
     - 48.5
     - 871.1
     - 1,593.1
     - 87.8
     - 39.2
   * - ``lnh_buf_slots`` (large)
     - present
     - 33.2
     - 1,651.4
     - 1,962.0
     - 82.1
     - 36.6
   * - ``lnh_hubctl_lmp`` (large)
     - present
     - 15.0
     - 1,226.9
     - 1,781.4
     - 86.9
     - 39.2
   * - ``lnh_hubctl`` (large)
     - present
     - 144.4
     - 1,091.9
     - 1,672.9
     - 67.5
     - 28.2
   * - ``lnh_buf_bank`` (large)
     - present
     - 131.0
     - 561.5
     - 1,425.4
     - 94.9
     - 8.4
   * - ``lnh_buf_reader`` (large)
     - present
     - 35.2
     - 819.2
     - 1,562.4
     - 84.3
     - 37.6
   * - ``lnh_buf_writer`` (large)
     - present
     - 79.4
     - 754.7
     - 1,496.3
     - 86.2
     - 39.1
   * - ``lnh_sched`` (large)
     - earlier
     - 24.8
     - 950.9
     - 1,629.1
     - 99.2
     - 40.1
   * - ``lnh_buf_hstore`` (large)
     - present
     - 64.0
     - 970.2
     - 1,596.1
     - 92.7
     - 44.3
   * - ``lnh_rx_ack`` (large)
     - earlier
     - 11.0
     - 1,329.2
     - 1,815.0
     - 69.7
     - 31.9
   * - ``lnh_port`` (upstream, large)
     - present
     - 87
     - 220.2
     - 1,316.0
     - 64.5
     - 30.0
   * - ``lnh_port`` (downstream, large)
     - present
     - 57
     - 226.6
     - 1,316.1
     - 62.5
     - 27.1

``lnh_tx_replay``, ``lnh_buf_reader``, ``lnh_buf_bank``, ``lnh_buf_hstore``, ``lnh_hubctl`` (whole, with its
counters, mailbox and ``lnh_hubctl_lmp``) were laid out again on the RTL with the check bits of the Tx header
buffer and the bank's error flags of one per codeword, and ``lnh_buf_writer`` once more after its rule for
rejected streams. The separate layout of ``lnh_tx_replay`` was made before the header buffer moved into
``lnh_tx_hdr_buf``.
The other units were laid out on RTL whose
sources and package fields have not changed since. The runs of ``lnh_buf_hstore``, ``lnh_hubctl`` and
``lnh_buf_writer`` shared the machine at a load average near 15, which explains their times. The header store
gave the same slack figures as its run before the check bits, in 28.2 minutes, and the controller had 54,479
cells and 648.9 ps of WC setup slack then, in 41.1 minutes. Before its rule for rejected streams the writer had
25,637 cells and 696.3 ps of WC setup slack, in 18.7 minutes.
``lnh_itp``, ``lnh_tx_itp_patch``, ``lnh_lmp`` and ``lnh_hubctl_lmp`` were laid out with the unit rule of
Constraints, and clock tree synthesis of each of these four found no hold violation.

``lnh_port`` contains every link unit of the port with its scheduler, so its runs also lay out
``lnh_rx_deframer`` at eight lanes (port 0) and ``lnh_tx_replay``, ``lnh_tx_framer``, ``lnh_rx_ack`` and
``lnh_sched`` as each port has them, on the present RTL. It is the largest block laid out here. As the upstream
port (``PORT_CONFIG=upstream``, port 0) it has 120,919 cells after layout with the tap, filler and buffer cells,
and 142,897 in the large build, where port 0 has five receive buffers. In both builds its worst setup path at WC
runs inside the eight-lane deframer, from ``index_q`` to ``skip_left_q`` (28 cells and 208.6 ps to spare in the
small build, 27 cells and 220.2 ps in the large). As a downstream port (``PORT_CONFIG=downstream``, port 1) it
has 93,011 cells (94,531 in the large build). Its worst setup path at WC runs from the ``link_i`` input to the
``itp_ready_o`` output (14 cells, 121.6 ps, and 168.6 ps in the large build), so it carries both port delays, and
its worst path between registers runs inside the four-lane deframer from ``index_q`` to ``skip_left_q``
(213.6 ps and 226.6 ps). At BC the worst setup paths of all four runs are port paths, from ``link_i`` to
``config_done_o`` and ``itp_ready_o``.

The four runs were made one after another in their detailed routes, with the steps up to global routing of the
next run beside them, on a machine shared with test runs, the hub syntheses and placement and a run of
``make ci``. Up to global routing each took 19 to 26 minutes with at most 1.7 GB. The detailed route and the
final report took 68 minutes with at most 15.8 GB for the small upstream run, 61 minutes and 17.7 GB for the
large upstream run, 44 minutes and 12.6 GB for the small downstream run and 38 minutes and 12.9 GB for the large
downstream run. Two detailed routes of ``lnh_port`` at once do not fit the machine's 23 GB.

The worst setup path of ``lnh_sched`` runs from its ``speed_i`` input to its ``lmp_ready_o`` output (9 cells),
so it carries both port delays. The worst setup path of ``lnh_buf_bank`` (one bank with its arbiter
``lnh_buf_arb`` and nine ``fakeram7_256x32`` macros) at WC also runs from an input (``addr_i``) to an output
(``grant_o``, 15 cells), and its worst hold path at BC ends at a data input of a macro with 0.9 ps. The worst
setup path of ``lnh_hubctl`` at both corners runs from its ``lmp_rx_valid_i`` input to its ``lmp_rx_ready_o``
output (10 cells), so it carries both port delays.

Runs that did not reach a routed design are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Outcome
   * - ``make pnr-unit UNIT=lnh_router``
     - With every input timed from the clock port, clock tree synthesis stopped. Hold repair found 1,624
       endpoints in violation and stopped at the flow's buffer limit after 2,409 buffers. The run with the unit
       rule is the one in the tables above.
   * - ``make pnr-unit UNIT=lnh_itp``
     - The first run, with every input timed from the clock port, stopped in clock tree synthesis with 202
       endpoints in hold violation (worst -72.8 ps) after 250 buffers. The second run, with the unit rule,
       found no hold violation after clock tree synthesis and is the one in the tables above.
   * - ``make pnr-unit UNIT=lnh_lmp``
     - Two earlier runs, with every input timed from the clock port, stopped in clock tree synthesis, the second
       at a core utilization of 55 % and a placement density of 0.70. See Constraints for the cause. The third
       run, with the unit rule, is the one in the tables above.
   * - ``make pnr-unit UNIT=lnh_sched``
     - In detailed routing the make processes of the run were ended from outside the flow (``Terminated``),
       while the detailed router itself ran to its end, so its log was lost. The run was then resumed from the
       routed result twice at the same time in the same work folder. One copy stopped at the filler cells, and
       the other passed and gives the figures in the tables above. Its detailed routing metrics report no DRC
       violation.
   * - ``make pnr-unit UNIT=lnh_buf_hstore``
     - An earlier run on the RTL before the start hold ended with exit status 2 after 76 seconds. Its cause was
       not kept. The run on the present RTL is the one in the tables above.

The runs marked present were made on the present RTL, on two or three cores each of the shared machine at a
load average of 10 to 35, two to five runs at a time. Some of them were paused for minutes while the machine ran
short of memory, which their wall times include. ``lnh_tx_replay`` and ``lnh_tx_credit`` have changed since
their layout only in assertions, which synthesis leaves out. The worst setup path of ``lnh_itp``, ``lnh_router``,
``lnh_buf_slots`` and ``lnh_hubctl_lmp`` in the large build runs from an input to an output, so it carries both
port delays: ``itp_valid_i`` to ``itp_valid_o`` in ``lnh_itp`` (4 cells), ``ret_valid_i`` to ``ret_ready_o`` in
``lnh_router`` (9 cells), ``fill_slot_i`` to ``slot_stat_o`` in ``lnh_buf_slots`` (8 cells) and ``word_i`` to
``rdata_o`` in ``lnh_hubctl_lmp`` (11 cells at WC). The last is a register read inside ``lnh_hubctl``, whose own
layout contains it. The worst setup path of ``lnh_buf_bank`` in the large build runs from ``addr_i`` to
``grant_o`` (17 cells) with 25.4 ps to spare at WC, against the budget of 444 ps outside the unit at each end. The
worst hold path of each run starts at ``rst_ni``.

The separate run of ``lnh_rx_deframer`` lays it out at four lanes, its default, on earlier RTL, and its
eight-lane instance is laid out inside the upstream ``lnh_port``. The separate runs of ``lnh_rx_deframer``,
``lnh_rx_ack``, ``lnh_sched``, ``lnh_tx_replay`` and ``lnh_tx_framer`` in the table were not repeated, because
these units are laid out on the present RTL inside ``lnh_port``.

Each hub has more than 40,000 cells, so its layout must be made at reduced sizes or unit by unit. In the
configuration of the large build (``BUILD=large``), in which each bank arbitrates 18 requesters instead of 12, the
router, scheduler, ITP unit and controller serve eight ports, and port 0 has five receive buffers, ``lnh_itp``,
``lnh_router``, ``lnh_sched``, ``lnh_rx_ack``, ``lnh_buf_slots``, ``lnh_buf_hstore``, ``lnh_buf_reader`` (port
0's), ``lnh_buf_writer`` (port 0's, with its queue of eight lines), ``lnh_buf_bank``, ``lnh_hubctl`` and
``lnh_hubctl_lmp`` are laid out, and ``lnh_port`` in both configurations. The units
of the pool are laid out one by one, the glue logic of the hubs (23,297 cells in the small hub and 49,266 in the
large) has no layout of its own, and the paths between units are timed after placement only in the small hub
(see Hub placement).

Gate-level simulation
---------------------

``make gls`` simulates the netlist of ``make synth BUILD=small`` (426,101 cells, 18 fakeram macros, present RTL)
with the platform's cell models in Icarus, with the flip-flop and latch models of ``dv/gls/lnh_gls_seq.v`` in
Verilator, and with the macro models of ``dv/gls``. The checks and their simulators are described in
``doc/verification.rst`` (Gate-level simulation). On the present netlist ``gls-cells`` and ``gls-xcheck``
passed, and so did the three top-level tests on the netlist (``gls-top_smoke``, ``gls-top_errors`` and
``gls-top_x2_smoke``), with the figures below. Verilator's conversion of the netlist took 70 minutes on one core
with at most 8.0 GB. Its C++ build runs at the job count of the make that starts it, and it took 7 minutes at
five jobs after the same build at one job had been stopped a tenth of the way through.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Result line
     - Run
   * - ``make gls-cells``
     - ``PASS gls-cells``
     - Icarus 13, 2,999,956 comparisons of the Verilator flip-flop models with the platform's, no difference.
   * - ``make gls-xcheck``
     - ``PASS gls-xcheck``
     - Icarus 13, 2,035 cycles from X. No unknown output after reset, and every output matches the RTL run.
   * - ``make gls-top_smoke``, ``make gls-top_errors``, ``make gls-top_x2_smoke``
     - ``PASS gls-top_smoke``, ``PASS gls-top_errors``, ``PASS gls-top_x2_smoke``
     - The netlist under the top-level testbench in Verilator, from random initial values (see
       ``doc/verification.rst``), 7, 144 and 7 µs of simulated time, 1 to 29 s each.
