# Synthesis, timing and layout

`make synth` maps the shipped design to ASAP7 with the OpenROAD flow scripts (`FLOW_HOME`) and times it before placement at the slow (WC) and fast (BC) corners against the 2.713 ns clock of `crb_dfe.sdc`. The design is far too large for one flat run, so it is synthesized bottom-up, one flow run per unique module.

## Units

`hier_elab.tcl` elaborates the top once with `read_slang --keep-hierarchy`, which gives one module per instance (for example `crb_dpd_branch$crb_dfe_top.g_chain[0].u_chain.u_dpd.g_branch[3].u_branch`). `hier_split.py` then merges instances whose elaborated text is identical once source locations are dropped and generated names are renumbered. Each class is one unique module (a module and its parameter values) and is named after its module and the first ten hex digits of the SHA-1 of its text, for example `crb_dpd_branch__1db85ba88b`.

A unique module is a unit, with a flow run of its own, when it is instantiated more than once anywhere in the design or when its module is listed in `UNITS`. Every other module is flattened into the unit that instantiates it. The split stops with an error if a unique module would be mapped in more than one run. Memory macros stay black boxes and are read from their Liberty views.

A unit is synthesized from its own RTLIL, in which the units below it are empty black boxes with exactly their elaborated ports. `unit_canon.tcl` takes the place of the flow's canonicalize step and the flow's `do-yosys` step maps the unit with `SYNTH_HIERARCHICAL=0`. The unit netlist contains one module, and a parent's netlist instantiates its children by their unit names, so the netlists of a unit and of every unit below it form a complete hierarchical netlist.

The flow's own `SYNTH_BLACKBOXES` is not used. It passes `--blackboxed-module` to read_slang, which keeps each instance's parameters on the cell but declares the black box with the default parameter values. `hierarchy` then truncates every port whose width depends on a parameter (warning `Resizing cell port`).

Because units are named by content, units of several tops can share one build folder. The elaborated text is deterministic for a given set of sources, but a change to the file list can renumber ports and reorder cells, so units whose logic did not change may still get new names and be synthesized again. The sources are tracked by content (`hier/<top>/sources.md5`), not by modification time.

## Timing

Each unit listed in `UNITS` is timed by `sta_synth.tcl` with the netlists of all units below it linked in, so every path inside the unit, across child boundaries included, is timed on real cells. Only the unit's own ports use the budgets of `crb_dfe.sdc`: 30 % of the period as input and output delay for setup and 20 ps for hold. Units that are not listed are timed inside the listed unit above them. High-fanout nets are buffered by `repair_design` (fanout 24) first, and clocks are ideal.

A flat timing of the whole shipped design does not fit the machine (`TOP_TIMING=flat` runs it anyway). By default (`TOP_TIMING=modules`) every child of the top is timed on its own as above, and the top is timed with port models in their place. A port model ends every input bit in a flip-flop and starts every output bit at one (`port_models.py`). The summary then checks the budgets that join the two:

| path | bound checked | limit |
| --- | --- | --- |
| unit output to unit input | latest output arrival of any child plus the modelled glue delay | input budget, 0.3 T |
| unit output to block output | latest output arrival of any child plus the modelled glue delay | 0.7 T |
| block input to unit input | block input budget plus the glue delay | input budget, 0.3 T |
| earliest unit output (hold) | earliest output arrival of any child | 20 ps |

The model's clock-to-output delay is counted on top of the child's own output arrival, so the first two bounds are pessimistic by about one clock-to-output delay. The timing report of each child also lists outputs that are reached from an input without a register (`feedthrough`).

## Targets and variables

| target or variable | meaning |
| --- | --- |
| `make synth` | elaboration, split, every unit's synthesis and timing, and the summary, which fails on any negative slack or missing report |
| `make -C syn hier` | elaboration and split only |
| `make -C syn netlists` | synthesis of the units of the modules in `NETLIST_MODULES` and of every unit below them, without timing (`make gls` uses it) |
| `TOP_TIMING` | `modules` (default) or `flat`, as described under Timing |
| `TOP`, `FILE_LIST`, `TOP_PARAMS` | top module, its file list and its parameter overrides (default `crb_dfe_top`, `rtl/crb_dfe.f`, shipped sizes) |
| `UNITS` | modules that are units even with one instance, so that they get timing reports of their own |
| `NUM_CORES` | threads per flow run (2) |
| `SYNTH_MEMORY_KB`, `STA_MEMORY_KB` | address-space limit per synthesis and per timing run |

Run it with `make -j2 synth` to keep two flow runs at a time.

## Outputs

| file in `BUILD` | content |
| --- | --- |
| `hier/<top>/units.json` | every unit with its module, instance count, absorbed modules, children and macros |
| `units/<unit>.rtlil` | the unit's synthesis input |
| `<unit>/netlist.v`, `<unit>/synth.log`, `<unit>/synth_time.txt` | netlist, flow log, and run time and peak memory of the flow run |
| `<unit>/timing.rpt`, `<unit>/sta_time.txt` | worst setup and hold slack per corner, worst paths, every failing endpoint with its startpoint, output arrival times, feedthrough outputs, and run time and peak memory of the timing run |
| `<top>/models.v` | port models of the top's children (`TOP_TIMING=modules`) |
| `summary_<top>.txt` | one line per unit (instances, standard cells and macros of the unit itself, run times, peak memory, slack) and the cell total of the design |

## Layout

`make pnr` lays out single units of the shipped design with the stock OpenROAD flow, one flow run per unit. The design has 6.8 million standard cells and 337 macros, far beyond what one flat run can place and route on this machine, so it is laid out unit by unit. A unit's input is its own synthesis netlist (`<unit>/netlist.v` from the rules above) together with the netlists of every unit below it, so the flow starts after synthesis (`SYNTH_NETLIST_FILES`) and links the complete hierarchy of the unit. Each run goes through floorplan, automatic macro placement, tap cells and power grid, global and detailed placement, clock tree synthesis with timing repair, global route with timing repair, detailed route, fill and the final report, in which OpenRCX extracts the parasitics.

Every unit is run from the same `pnr_config.mk` and `pnr.sdc`. The config includes `config.mk`, so the platform, corners, macro views and halo are those of synthesis, and adds the layout settings below.

| variable | value | reason |
| --- | --- | --- |
| `CORE_UTILIZATION` | 15 % | the tallest macro (`fakeram7_256x32`, 8.36 x 42 um) and its halo must fit the core of the smallest unit that holds one |
| `CORE_ASPECT_RATIO`, `CORE_MARGIN` | 1, 2 um | |
| `PLACE_DENSITY` | 0.5 | |
| `HOLD_SLACK_MARGIN` | 10 ps | hold is repaired to 10 ps so that routing detours do not bring it back below zero |
| `SETUP_SLACK_MARGIN` | 0 | |

`pnr.sdc` sets the clock and port budgets of `crb_dfe.sdc` (2.713 ns on `i_clk`, 30 % of the period as maximum and 20 ps as minimum input and output delay on every port, the reset included). The flow copies the SDC into its own folders, so the values are repeated there rather than sourced. The port delays count from the clock at the unit's first register in name order (`-reference_pin`). Outside the unit the same clock tree drives the registers that launch and capture these paths, and a delay counted from the ideal clock edge would ask for the full insertion delay of the unit's own tree as hold buffering on every input and would leave the same amount out of every input setup check. Before clock tree synthesis the reference arrives at time zero, as in `crb_dfe.sdc`.

After finishing, `pnr_report.tcl` loads the final database, reads the extracted parasitics for both corners, propagates the clock and writes `pnr.rpt`: standard cells and macros (fill and tap cells excluded), core area and utilization, signal nets with two or more pins and no wire, and the worst setup and hold slack at WC and BC. The router's violation count after its last iteration comes from its metrics (`5_2_route.json`). `pnr_summary.py` prints one row per unit and fails the target on a flow run that failed or was stopped, a missing or incomplete report, a router violation, an unrouted net, a negative slack, or a unit of the design that was not laid out.

| target or variable | meaning |
| --- | --- |
| `make -C syn pnr` | synthesis of the listed units and those below them where needed, one layout run per unit, and the summary |
| `make -C syn pnr-summary` | the summary of the runs in `PNR_BUILD` without running anything |
| `PNR_MODULES` | modules laid out, every unique module of each (default `crb_cfr_mem_port crb_cfr_pulse_gen crb_dac_port crb_timing crb_axi_mem`) |
| `PNR_BUILD` | layout folder (default `$(BUILD)/pnr`), one folder per unit |
| `PNR_TIME_LIMIT` | wall-clock limit of one unit's flow run in seconds (3600); a stopped run is listed with the last stage it completed |
| `PNR_MEMORY_KB` | address-space limit per flow run |

A finished unit is not run again while its inputs are unchanged, and a failed or stopped one is not either. Remove the unit's folder in `PNR_BUILD` to repeat its run. Run `make pnr` without `-j`, because a layout run can take several gigabytes and two threads.

| file in `PNR_BUILD/<unit>` | content |
| --- | --- |
| `status.txt` | exit status of the flow run (124 when it was stopped at the time limit) |
| `report.log` | output of the report run |
| `flow.log`, `flow_time.txt` | flow output, and run time and peak memory of the flow run |
| `pnr.rpt` | the figures of the summary row |
| `logs/`, `reports/`, `results/` | the flow's own logs, reports and results (`6_final.odb`, `6_final.spef`, `6_final.gds`) |

### Layout results

Measured by `make pnr` on the shipped design. Slack is in ps after routing, with extracted parasitics and the propagated clock. Cells are the standard cells of the unit and of every unit below it, after the flow's buffering and timing repair, without fill and tap cells. Run time is the wall-clock time of one flow run with two threads on the shared 8-core machine, at a load average of about 30 during these runs.

| unit | cells | macros | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_timing | 42 | 0 | 34.0 | 18.6 % | yes | 0 | 1755.1 | 40.8 | 1829.7 | 30.7 | 7.0 |
| crb_cfr_mem_port | 513 | 1 | 2783.4 | 16.0 % | yes | 0 | 1632.4 | 11.1 | 1773.3 | 6.8 | 13.2 |
| crb_dac_port | 417 | 0 | 320.4 | 17.5 % | yes | 0 | 1493.6 | 75.8 | 1693.9 | 47.7 | 13.9 |
| crb_axi_mem | 3568 | 0 | 2840.7 | 16.5 % | yes | 0 | 1278.8 | 42.8 | 1577.3 | 32.2 | 29.9 |
| crb_cfr_pulse_gen | stopped in detailed route at the 60-minute limit | | | | no | | | | | | 60.0 |

The hold failures of synthesis at the fast corner (flip-flop to memory macro pins, -2.3 ps before placement) do not remain in the two units that contain such paths. In `crb_cfr_mem_port` the request registers reach the `fakeram7_256x32` pins with +6.8 ps after routing. In `crb_cfr_pulse_gen` the write registers reach the `fakeregfile_128x64` pins with +9.5 ps after clock tree synthesis and before any repair, and the run was stopped in its first detailed route iteration, so the unit has no post-route figures. Its timing after global route was read once with OpenROAD from the global route result (`5_1_grt.odb`, parasitics estimated from the global route), outside `make pnr`: +820.4 ps setup and +31.3 ps hold at WC, +1688.3 ps setup and +10.1 ps hold at BC. These figures do not count as a pass. The third path of that kind, from the cancellation registers to the delay line macro, lies in `crb_cfr_stage`, which was not laid out.

Every other unit of the design was not attempted, 48 of the 53 units, among them every unit with more than 40,000 cells including the units below it (`crb_regs` with its chain blocks at about 51,000 cells by the synthesis counts, `crb_cfr_stage`, `crb_tx_chain`, the adaptation engine and the top). At the rate measured here a 16,000-cell unit does not finish within the hour, so these need a less loaded machine, more threads or a further split. `make pnr` therefore fails on the stopped run and on the units not laid out.

## Limits

Constants are not propagated across unit boundaries, so a port tied off in a parent still drives logic in the child. ABC maps a parent without the arrival times at its children's outputs. Cell counts are those of synthesis, before `repair_design` adds buffers.

Layout gives each unit its own floorplan, pin placement and clock tree, so the parent's floorplan, the pin positions it needs and the clock skew between units are not checked. A unit's paths through its ports are checked against the budgets of synthesis only. The low utilization leaves every unit far larger than it would be inside a floorplan of the block.
