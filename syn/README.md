# Synthesis, timing and layout

`make synth` maps the shipped design to ASAP7 with the OpenROAD flow scripts (`FLOW_HOME`) and times it before placement at the slow (WC) and fast (BC) corners against the 2.71267 ns clock (368.64 MHz) of `crb_dfe.sdc`. The design is far too large for one flat run, so it is synthesized bottom-up, one flow run per unique module.

## Units

`hier_elab.tcl` elaborates the top once with `read_slang --keep-hierarchy`, which gives one module per instance (for example `crb_dpd_branch$crb_dfe_top.g_chain[0].u_chain.u_dpd.g_branch[3].u_branch`). `hier_split.py` then merges instances whose elaborated text is identical once source locations are dropped and generated names are renumbered. Each class is one unique module (a module and its parameter values) and is named after its module and the first ten hex digits of the SHA-1 of its text, for example `crb_dpd_branch__1db85ba88b`.

A unique module is a unit, with a flow run of its own, when it is instantiated more than once anywhere in the design or when its module is listed in `UNITS`. Every other module is flattened into the unit that instantiates it. The split stops with an error if a unique module would be mapped in more than one run. Memory macros stay black boxes and are read from their Liberty views.

A unit is synthesized from its own RTLIL, in which the units below it are empty black boxes with exactly their elaborated ports. `unit_canon.tcl` takes the place of the flow's canonicalize step and the flow's `do-yosys` step maps the unit with `SYNTH_HIERARCHICAL=0`. The unit netlist contains one module, and a parent's netlist instantiates its children by their unit names, so the netlists of a unit and of every unit below it form a complete hierarchical netlist.

The flow's own `SYNTH_BLACKBOXES` is not used. It passes `--blackboxed-module` to read_slang, which keeps each instance's parameters on the cell but declares the black box with the default parameter values. `hierarchy` then truncates every port whose width depends on a parameter (warning `Resizing cell port`).

Because units are named by content, units of several tops can share one build folder. The elaborated text is deterministic for a given set of sources, but a change to the file list can renumber ports and reorder cells, so units whose logic did not change may still get new names and be synthesized again. The sources are tracked by content (`hier/<top>/sources.md5`), not by modification time, and so is the `UNITS` list (`hier/<top>/units.txt`). A unit's name does not change when a module below it becomes a unit, so its synthesis input is written again whenever its list of absorbed modules and black boxes changes, and only then. Without that, the parent's old netlist would still contain the new unit's logic and the module would be mapped twice.

Layout takes one unit at a time, so a unit should hold no more than about 40,000 standard cells of its own. The largest units are therefore cut at their submodules, which are listed in `UNITS` for that reason. Every module that was cut drives its outputs from registers. The table gives the own cells before the cuts from `make synth` on revision `15fe05e` and after them from `make synth` on revision `0df9920`, whose RTL differs only in the hold buffers of the memory wrappers and the statistics registers.

| unit | own cells before | modules made units, own cells | own cells after |
| --- | --- | --- | --- |
| `crb_duc_carrier` | 110,607 | `crb_duc_halfband` 32,865, `crb_duc_x3` 63,122 | 21,289 |
| `crb_align` | 93,595 | `crb_align_gain_sum` 30,863, `crb_align_refine` 17,118, `crb_align_apply` 9,409 | 39,260 |
| `crb_corr_accum` | 77,106 | `crb_accum_scale` 29,064, `crb_accum_power` 9,766 | 39,218 |
| `crb_solver` | 63,672 | `crb_solver_work` 35,352, with its flip-flop memory `crb_ram_1r1w_array` 25,023 | 10,307 |
| `crb_lut_synth` | 42,128 | none | 42,128 |

Two units stay above the size, because their own logic has no submodule to cut at. The x3 interpolator (`crb_duc_x3`) is one module of 63,122 cells, and `crb_lut_synth` keeps 42,128 cells of its own next to its step and conversion units, which were units already.

Timed alone with the port budgets, every new unit meets setup at both corners, the least slack being +487.5 ps at WC in `crb_align_gain_sum`. With the hold buffers of the memory wrappers every one also meets hold, `crb_solver_work` included, whose working memory banks take address and enable pins straight from the unit's inputs (+2.6 ps at WC and +12.1 ps at BC in `make synth` of revision `0df9920`).

## Timing

Each unit listed in `UNITS` is timed by `sta_synth.tcl` with the netlists of all units below it linked in, so every path inside the unit, across child boundaries included, is timed on real cells. Only the unit's own ports use the budgets of `crb_dfe.sdc`: 30 % of the period as input and output delay for setup and 20 ps for hold. Units that are not listed are timed inside the listed unit above them. High-fanout nets are buffered by `repair_design` (fanout 24) first, and clocks are ideal.

A flat timing of the whole shipped design does not fit the machine (`TOP_TIMING=flat` runs it anyway). By default (`TOP_TIMING=modules`) every child of the top is timed on its own as above, and the top is timed with port models in their place. A port model ends every input bit in a flip-flop and starts every output bit at one (`port_models.py`), and each flip-flop is named after its port bit (`model_in_i_pwdata[3]`).

Besides the latest and earliest output arrival, the report of every unit gives the latest arrival of the outputs launched by its registers (paths from the clock pins of `all_registers`), the latest path of every output, and the outputs that an input reaches without a register (feedthrough outputs). A feedthrough output arrives as late as the unit's inputs allow, so the registered figure does not cover it. Its port model starts it at a flip-flop named `model_through_<bit>`, and the top's report lists every endpoint that each such flip-flop reaches. The summary then checks the budgets that join the two:

| path | bound checked | limit |
| --- | --- | --- |
| unit output to unit input | latest registered output arrival of any child plus the modelled glue delay | input budget, 0.3 T |
| unit output to a register of the top | latest registered output arrival of any child plus the modelled glue delay | required time of the register |
| unit output to block output | latest output arrival of any child, feedthrough outputs included, plus the modelled glue delay | 0.7 T |
| block input to unit input | block input budget plus the glue delay | input budget, 0.3 T |
| earliest unit output (hold) | earliest output arrival of any child | 20 ps |
| feedthrough output of a child | every endpoint it reaches at the top | block outputs only |

The registered figure covers an output that no input reaches only if every path to it starts at a register, so the summary fails any such output whose latest path arrives later than that figure. It also fails when the top's report holds a different number of feedthrough outputs than the children's reports, counted once per instance, and it names both pins of every feedthrough output that reaches a unit input or a register of the top. The model's clock-to-output delay is counted on top of the child's own output arrival, so the first three bounds are pessimistic by about one clock-to-output delay.

## Targets and variables

| target or variable | meaning |
| --- | --- |
| `make synth` | elaboration, split, every unit's synthesis and timing, and the summary, which fails on any negative slack or missing report |
| `make -C syn hier` | elaboration and split only |
| `make equiv` | the tree's units proved equivalent to those of `EQUIV_BASE`, as described under Equivalence |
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
| `<unit>/timing.rpt`, `<unit>/sta_time.txt` | worst setup and hold slack per corner, worst paths, every failing endpoint with its startpoint, output arrival times (all outputs, registered outputs and each output), feedthrough outputs, for the top the endpoints of every feedthrough output of its children, and run time and peak memory of the timing run |
| `<top>/models.v` | port models of the top's children, with their feedthrough outputs (`TOP_TIMING=modules`) |
| `summary_<top>.txt` | one line per unit (instances, standard cells and macros of the unit itself, run times, peak memory, slack) and the cell total of the design |

## Equivalence

`make equiv` proves that the units of the tree implement the same logic as the units that `make synth` last mapped, so that the synthesis and timing figures still describe the tree after changes that keep the logic. It elaborates revision `EQUIV_BASE` (default `9949c8d`, the last revision that changed the RTL, whose units the current synthesis figures describe) and the tree with `make -C syn hier`, both cut with the tree's `UNITS`, and pairs their units from the top down by instance name. A unit whose name is unchanged has the same text. The top's name carries no hash, so the top is always proved, and a proof from an earlier run in the same folder is taken only for the same top text. Every other pair is proved by `equiv.py` with yosys: both units flattened, the units below them kept as black boxes under their old names, `equiv_make`, `equiv_simple -seq 4`, `equiv_induct -seq 4` and `equiv_status -assert`. A unit passes only if yosys reports every `$equiv` cell proven.

Registers renamed since the base are listed in `equiv_renames.txt`, so that they are matched by their new names. An internal net whose bits are ordered differently in the two texts (an unpacked array written as a packed one), or one that differs only where no port can see it (the sign of a zero that an adder ignores), cannot be matched by name. Such nets that are known are listed per module in `equiv_unmatched.txt`, together with the child units that a proof must inline because those nets reach them. When a proof leaves only such nets unproven, and none of them is a port, it is run again with them left out of the matching, at most three more times, and the summary names them. Leaving a net out removes a match point and never an obligation, because every port is still matched and proved. A proof that runs past `--timeout` (two hours per unit) fails. The summary (`BUILD/equiv/summary.txt`) gives one line per unit.

## Layout

`make pnr` lays out every unit of the shipped design with the stock OpenROAD flow, starting from the synthesis netlists (`SYNTH_NETLIST_FILES`). The design has 7.50 million standard cells and 337 macros, far beyond what one flat run can place and route on this machine, so it is laid out bottom-up. A unit of at most `PNR_WHOLE_CELLS` (40,000) standard cells, counted with every unit below it, is laid out whole. A larger unit is laid out from its own netlist, and each of its child units is placed as a hard macro (a block) from the child's own layout. Every run goes through floorplan, automatic macro placement, tap cells and power grid, global and detailed placement, clock tree synthesis with timing repair, global route with timing repair, detailed route, fill and the final report, in which OpenRCX extracts the parasitics. A run whose layout is a block of a parent then writes its abstract with the flow's `generate_abstract` target.

### Scope

`pnr_scope.py` reads the synthesis statistics of every unit and counts its standard cells with those of every unit below it, each child unit as often as it is instantiated. It assigns the layout runs from the top unit down.

| unit | layout |
| --- | --- |
| at most `PNR_WHOLE_CELLS` cells with the units below it | a whole run: its netlist with the netlists of every unit below it linked in, flat |
| above `PNR_WHOLE_CELLS` | a run with blocks: its own netlist and those of its memory wrappers, with every other child unit as a block |
| child unit of a run with blocks, other than a memory wrapper | a run of its own, by the same two rules |
| memory wrapper (memory macros and no unit below it) | linked into the netlist of each run with blocks that holds it, never a block |
| any other unit | laid out inside the whole run of an ancestor |

The top unit and every child block have a run, so every unit is laid out at least once. A unit held both by a whole unit and by a unit with blocks (`crb_sat_counter` in `crb_regs_chain` and in `crb_stats`) is laid out inside the whole run and again as a block.

The memory wrappers (`crb_ram_1r1w`, `crb_ram_1rw`) are linked rather than laid out as blocks, because registers of the parent drive their macro pins directly. Hold repair can close these flip-flop to macro paths, whose hold buffers global placement removes, only when both ends lie in one layout. A wrapper holds little more than its macro, so a layout of its own would leave hold repair almost nothing to work with, and its pins have no timing of their own without the registers that drive them.

A parent reads a block from the abstract of the block's run: `<unit>.lef` from `write_abstract_lef -bloat_occupied_layers` and one Liberty timing model per corner from `write_timing_model` (`<unit>_WC.lib`, `<unit>_BC.lib`). The abstract covers every layer that the block uses with an obstruction over the whole block, so the parent can reach the block's power pins only from a layer above the block's top layer. Each run therefore has a height, which is 0 for a whole run or a run without child blocks and otherwise one more than that of its highest child block. The run routes its signals from M2 up to the layer that `PNR_LAYERS` gives for its height, and the power stripes of that layer are its power pins.

| height | top routing layer and power pins | runs |
| --- | --- | --- |
| 0 | M5 | every whole unit |
| 1 | M6 | units whose blocks are all whole units (`crb_cfr_cancel`, `crb_regs`) |
| 2 | M7 | `crb_cfr_stage`, `crb_duc`, `crb_adapt_engine` |
| 3 | M8 | `crb_tx_chain` |
| 4 | M9 | `crb_dfe_top` |

The design is four levels deep above its whole units (`crb_dfe_top`, `crb_tx_chain`, `crb_cfr_stage`, `crb_cfr_cancel` over `crb_cfr_pulse_gen`) and ASAP7 has nine metal layers, so the whole units must stop at M5 for the top to be laid out at all. `pnr_scope.py` stops with an error when a run would need a layer above M9, and also when a unit's netlist and the split disagree on the units below it, which is how a parent netlist left over from an earlier split shows.

### Floorplan

Every run is laid out on a square core of its own. The side of the core is the largest of the three figures below, and the core and die corners (`CORE_AREA`, `DIE_AREA`, with 2 um between the core and die edges) are written for the flow. For a whole run, the scope step computes them from the synthesis statistics of the unit and of every unit below it (`runs/<unit>.mk` in `PNR_BUILD`). A run with blocks is sized in the run itself, once every block has its abstract: `pnr_scope.py --parent` reads the size of each block from its abstract LEF, counts the cells and macros of the unit and its memory wrappers, and writes `<unit>/floorplan.mk`.

| figure | rule | reason |
| --- | --- | --- |
| area | the standard cell area at `PNR_UTILIZATION` (45 %) plus, for every macro and block, its width and height each enlarged by its halo on both sides (2 um, `MACRO_PLACE_HALO`) and by a channel of `PNR_MACRO_CHANNEL` (5 um) | buffering and timing repair add about a tenth to the synthesis area, so the cells end near 50 %, a usual density for ASAP7 routing, and the halo and channel leave the macro and block pins room for their wires and buffers |
| macros | the enlarged macros and blocks fit in rows across the core, tallest first and without rotation | the area alone does not make a core tall enough for a 42 um or 166.6 um macro, nor for two rows of capture buffers |
| pins | the perimeter holds every port bit two tracks apart (0.096 um on M4 and M5, the pin placer's default) with a quarter to spare | the corners and the M5 power stripes take some positions, and a unit with many ports and few cells (`crb_adapt_seq`, 3,223 pins) would otherwise not place its pins |

In a run with blocks the halo is the larger of 2 um and half a pin pitch (0.048 um) for every signal pin on one side of a block, a quarter of its pins, taken over its blocks, and the flow's macro placer keeps the same halo (`MACRO_PLACE_HALO`). The parent routes over a block only on its own top layer, which runs in one direction, so the wires to the pins of a block leave through the gaps between blocks, and two halos give each gap one pin pitch per pin of a block side. The flow's macro placer places the memory macros and the blocks. The utilization reported after layout counts cells, macros and blocks together, so a run whose core is set by its macros, blocks or pins shows less than 45 %.

The power grid of every run is built by `pnr_pdn.tcl`. It has the M1 and M2 rails, M5 stripes (0.12 um every 5.4 um) and stripes on every layer above M5 up to the run's top layer (M6 0.288 um every 5.4 um, M7 to M9 0.288 um every 10.8 um), each layer connected to the one below. Each memory macro and block is connected from the layer just above its power pins, so memory macros are connected from M5 to their M4 pins and a block of height h from M(6+h) to its pins on M(5+h). A stripe is cut over a block only on the layers that the block occupies. The flow's own `BLOCKS` support is not used, because it builds each block from a config file in a design folder of its own, looks for timing models named `_typ`, `_fast` and `_slow` where the abstract of a run with `CORNERS = WC BC` names them by those corners, and its grids (`BLOCK_grid_strategy.tcl`, `BLOCKS_grid_strategy.tcl`) join blocks to a parent for one level of hierarchy.

### Settings

Every run uses the same `pnr_config.mk` and `pnr.sdc`. The config includes `config.mk`, so the platform, corners, macro views and halo are those of synthesis, and adds the layout settings below.

| variable | value | reason |
| --- | --- | --- |
| `CORE_AREA`, `DIE_AREA` | per run, as under Floorplan | `CORE_UTILIZATION` is left empty, because the flow takes one floorplan method only |
| `MAX_ROUTING_LAYER` | M5 for a whole run, one layer more for each level of blocks below a run (Scope) | a parent routes and connects power only above its blocks |
| `MACRO_PLACE_HALO` | 2 um, and in a run with blocks as under Floorplan | the macro placer otherwise packs blocks 4 um apart, and the first layout of `crb_regs` (four blocks of 1,024 pins) did not finish global route with such gaps |
| `PDN_TCL` | `pnr_pdn.tcl` | power pins on the run's top layer and connections to the blocks, as under Floorplan |
| `ADDITIONAL_LEFS`, `WC_LIB_FILES`, `BC_LIB_FILES`, `ADDITIONAL_GDS` | the abstract LEF, the WC and BC timing models and the final GDS of each child block | the blocks' views for placement, routing, timing at both corners and the merged GDS |
| `PLACE_DENSITY` | 0.62 | above the cell density of every unit after timing repair |
| `GPL_TIMING_DRIVEN` | 1 | in the sparse cores of an earlier floorplan rule the counters of `crb_stats` missed setup after clock tree synthesis and `crb_regs_adapt` after routing, and timing-driven placement keeps such paths short |
| `GPL_ROUTABILITY_DRIVEN` | 1 | at 45 to 50 % the lower metal layers of ASAP7 can congest, and routability-driven placement spreads the congested bins before global route |
| `PLACE_PINS_ARGS` | not set (two tracks) | pins one track apart left a metal spacing violation between two neighbouring M4 pins at the core edge of `crb_timing`, which two-track spacing avoids, so the core is sized for the pins instead |
| `HOLD_SLACK_MARGIN` | 25 ps | hold is repaired against estimated parasitics, and after detailed routing the BC hold slack of input to macro pin paths fell by up to 11 ps |
| `SETUP_SLACK_MARGIN` | 0 | |

`pnr.sdc` sets the clock and port budgets of `crb_dfe.sdc` (2.71267 ns on `i_clk`, 30 % of the period as maximum and 20 ps as minimum input and output delay on every port, the reset included). The flow copies the SDC into its own folders, so the values are repeated there rather than sourced. The port delays count from the clock at the unit's first register in name order (`-reference_pin`). Outside the unit the same clock tree drives the registers that launch and capture these paths, and a delay counted from the ideal clock edge would ask for the full insertion delay of the unit's own tree as hold buffering on every input and would leave the same amount out of every input setup check. Before clock tree synthesis the reference arrives at time zero, as in `crb_dfe.sdc`. A unit without registers counts its port delays from the ideal clock edge. OpenSTA counts a block with setup and hold checks in its timing model as a register, so the reference of a run with blocks can be the clock pin of a block.

In a run with blocks, the paths between the unit's own logic and its blocks are timed through the blocks' timing models, which the block's run writes from its routed layout with extracted parasitics and its propagated clock tree. The clock tree of the parent ends at the block clock pins, and the insertion delay inside each block is part of its model.

### Report and summary

After finishing, `pnr_report.tcl` loads the final database, reads the extracted parasitics for both corners, propagates the clock and writes `pnr.rpt`: standard cells, and macros and blocks (fill and tap cells excluded), core area and utilization, signal nets with two or more pins and no wire, the worst setup and hold slack at WC and BC, and for runs with macros or blocks the worst hold path into a macro or block input pin at each corner, once from any startpoint and once from registers only, a block counting as a register. The router's violation count after its last iteration comes from its metrics (`5_2_route.json`).

`pnr_summary.py` prints one row per run, the units that each run lays out together with its child blocks, and the macro hold paths. It fails the target on a run that was not laid out or not started for want of a block's abstract, a flow run that failed or was stopped, a block run without its abstract, a missing or incomplete report or a figure missing from it, a router violation, an unrouted net, or a setup or hold slack that is not positive, and on any unit of the design that no run lays out.

### Running it

| target or variable | meaning |
| --- | --- |
| `make -C syn pnr` | synthesis of every unit where needed, the scope, every layout run, and the summary (`make pnr` at the top calls it) |
| `make -C syn pnr-summary` | the summary of the runs in `PNR_BUILD` without running anything |
| `PNR_WHOLE_CELLS` | largest unit laid out whole, in standard cells with the units below it (40000) |
| `PNR_MODULES` | modules or units whose runs, with the runs of their blocks, this invocation makes (default every run); the summary still covers every run |
| `PNR_BUILD` | layout folder (default `$(BUILD)/pnr`), one folder per run |
| `PNR_JOBS` | runs at a time (default the machine's memory over `PNR_RUN_KB`, at least one) |
| `PNR_RUN_KB` | memory counted per run for `PNR_JOBS` (9500000, about what the detailed route of a 40,000-cell unit took) |
| `PNR_NUM_CORES` | threads per run (default the cores of the machine over `PNR_JOBS`, at least one) |
| `PNR_TIME_LIMIT` | wall-clock limit of one flow run in seconds (14400); a stopped run is listed with the last stage it completed |
| `PNR_DEADLINE` | a time (as `date -d` reads it) by which every run is stopped; each run's limit is shortened to the time left, and a run is not started with less than a minute left; `date -d` reads a bare time of day as today, so a deadline after midnight needs its date (`2026-12-22 01:40`) |
| `PNR_MEMORY_KB` | address-space limit per flow run |
| `PNR_UTILIZATION`, `PNR_MACRO_CHANNEL` | standard cell utilization (45 %) and macro channel (5 um) of the floorplan rule |

With the defaults, a machine of 8 cores and 23 GB makes two runs at a time with four threads each, and one of 2 cores and 24 GB two runs with one thread each. The flow's own rules must run one after the other, so each flow run is started without the jobserver of the outer make, and the runs themselves are made by an inner make with `-j$(PNR_JOBS)` and `-k`, so that the summary follows even when a run could not be started. A run with blocks starts only when the runs of all its blocks have ended. When one of them left no abstract, the parent is not started and its status names the missing views.

A finished run is not made again while its inputs are unchanged, and a failed or stopped one is not either. Remove the run's folder in `PNR_BUILD` to repeat it. A block's new run makes every run above it again.

| file in `PNR_BUILD` | content |
| --- | --- |
| `scope.json`, `scope.mk` | every run with its layout, height and top layer, cells, macros, blocks, linked units and the units it covers, and every unit of the design with its cells and whether a run covers it |
| `runs/<unit>.mk` | top routing layer and blocks of each run, and the core and die of a whole run |
| `<unit>/floorplan.mk`, `<unit>/floorplan.json` | core and die of a run with blocks, and the block sizes it was computed from |
| `summary.txt` | output of the summary |
| `<unit>/status.txt` | exit status of the flow run (124 when it was stopped at the time limit) and the limit it ran with, or the missing block views of a run that was not started |
| `<unit>/report.log` | output of the report run |
| `<unit>/flow.log`, `<unit>/flow_time.txt` | flow output, and run time and peak memory of the flow run |
| `<unit>/pnr.rpt` | the figures of the summary row |
| `<unit>/logs/`, `reports/`, `results/` | the flow's own logs, reports and results (`6_final.odb`, `6_final.spef`, `6_final.gds`, and for a block `<unit>.lef`, `<unit>_WC.lib`, `<unit>_BC.lib`) |

### Layout results

The runs below were made under the rule above, on the netlists of revision `15fe05e`, before the hold buffers of the memory wrappers, the statistics change and the additional units of the split. Every unit in the table except `crb_cfr_mem_port` keeps its name, and so its netlist, in the current tree. `crb_cfr_mem_port` holds a memory wrapper, which now has its hold buffers, so its row describes the unit before that change. Each run used two threads. The machine (8 cores, 23 GB) was shared with synthesis, test builds and `.ci/run`, at load averages of 5 to 17. Cells are counted after routing without fill and tap cells, and slack is in ps after routing with extracted parasitics and the propagated clock. Run time is the wall-clock time of the flow run, and peak memory that of its largest step.

| run | layout | top layer | cells | blocks | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) | peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_protect_chain | whole | M5 | 22,929 | 0 | 6,839.4 | 45.3 % | yes | 0 | 141.4 | 35.2 | 632.8 | 26.3 | 136.1 | 6,794 |
| crb_solver_newton | whole | M5 | 16,701 | 0 | 5,138.7 | 44.1 % | yes | 0 | 458.8 | 41.4 | 1183.7 | 26.5 | 109.1 | 5,057 |
| crb_regs_chain | whole | M5 | 14,371 | 0 | 4,494.5 | 45.9 % | yes | 0 | 306.8 | 34.0 | 1113.8 | 24.7 | 80.9 | 5,051 |
| crb_cfr_mem_port | whole | M5 | 583 | 0 (one memory macro) | 2,667.8 | 16.8 % | yes | 0 | 1661.3 | 39.3 | 1789.0 | 21.4 | 11.9 | 1,522 |
| crb_sat_counter | whole | M5 | 223 | 0 | 67.4 | 45.6 % | yes | 0 | 1448.5 | 59.9 | 1677.6 | 42.0 | 6.2 | 1,085 |
| crb_regs_chain, with `PNR_WHOLE_CELLS` at 10,000 | blocks | M6 | 10,973 | 20 x crb_sat_counter | 12,332.3 | 37.1 % | yes | 0 | 226.9 | 41.2 | 1070.6 | 29.6 | 114.6 | 6,306 |

The last row is a test of the runs with blocks at a threshold below the default, so that `crb_regs_chain` is laid out from its own netlist with its twenty saturation counters as blocks from the abstract of the `crb_sat_counter` run. Its power grid connects every block from M6 to the block's M5 pins (two to four vias per net inside each block outline, and `check_power_grid` finds every power shape connected), and the worst hold into a block pin is +79.9 ps at BC. The same unit laid out whole at the default threshold is the third row. `crb_regs_chain` of the third row was laid out by the make rules before the abstract step was added, with the same settings and core, so it has no abstract, and its parent `crb_regs` can start only after the run is repeated.

Four runs of the current tree (`crb_protect_chain`, `crb_solver_newton`, `crb_regs_chain` and `crb_sat_counter`) have a clean layout of their current netlists. The run of `crb_regs_chain` has no abstract, as above. Every other run, and every run with blocks above them (`crb_protect`, `crb_regs`, `crb_solver` and every parent up to `crb_dfe_top`), was not started, so `make pnr` fails. The earlier layouts, made under the rule of at most 60,000 cells laid out flat with routing up to M7, are not results of this flow and are not listed.

## Limits

Constants are not propagated across unit boundaries, so a port tied off in a parent still drives logic in the child. ABC maps a parent without the arrival times at its children's outputs. Cell counts are those of synthesis, before `repair_design` adds buffers.

Hold into the top's own registers is timed from the port models' clock-to-output delay, not from the earliest output arrival of the children, and the summary does not compare the two. In `make synth` of revision `0df9920` the earliest output of any child leaves at 35.3 ps at BC, and the earliest modelled path reaches a register of the top at 29.8 ps with the model's clock-to-output delay included, so the check was conservative in that run.

A block is fixed once its run has ended. A parent times the paths into and out of each block through the block's timing models but cannot repair a path inside a block, and a block that fails timing at its pins inside a parent needs a new run of its own. A parent routes over its blocks on its top layer only, which runs in one direction, so every wire to a block pin that faces another block or a far port runs through the gaps between blocks, and a parent with many block pins (`crb_regs`, 4,096 block pins and 4,527 ports) depends on the halo rule under Floorplan for its global route. Whole units route on four layers (M2 to M5), which leaves the dense whole units less routing room than the six layers of the flow's default. Two units keep more than 40,000 cells of their own after the cuts of Units, because their logic has no submodule to cut at (`crb_duc_x3` with 63,122 and `crb_lut_synth` with 42,128 cells), and each is one flat run for its own cells, with memory and run time to match. A unit whose core follows its macros or its pins rather than its cells (`crb_adapt_seq`, `crb_cfr_mem_port`) is laid out larger than it would be inside a floorplan of the block, with longer wires between its pins and its cells.
