# Synthesis, timing and layout

`make synth` maps the shipped design to ASAP7 with the OpenROAD flow scripts (`FLOW_HOME`) and times it before placement at the slow (WC) and fast (BC) corners against the 2.71267 ns clock (368.64 MHz) of `crb_dfe.sdc`. The design is far too large for one flat run, so it is synthesized bottom-up, one flow run per unique module.

## Units

`hier_elab.tcl` elaborates the top once with `read_slang --keep-hierarchy`, which gives one module per instance (for example `crb_dpd_branch$crb_dfe_top.g_chain[0].u_chain.u_dpd.g_branch[3].u_branch`). `hier_split.py` then merges instances whose elaborated text is identical once source locations are dropped and generated names are renumbered. Each class is one unique module (a module and its parameter values) and is named after its module and the first ten hex digits of the SHA-1 of its text, for example `crb_dpd_branch__1db85ba88b`.

A unique module is a unit, with a flow run of its own, when it is instantiated more than once anywhere in the design or when its module is listed in `UNITS`. Every other module is flattened into the unit that instantiates it. The split stops with an error if a unique module would be mapped in more than one run. Memory macros stay black boxes and are read from their Liberty views.

A unit is synthesized from its own RTLIL, in which the units below it are empty black boxes with exactly their elaborated ports. `unit_canon.tcl` takes the place of the flow's canonicalize step and the flow's `do-yosys` step maps the unit with `SYNTH_HIERARCHICAL=0`. The unit netlist contains one module, and a parent's netlist instantiates its children by their unit names, so the netlists of a unit and of every unit below it form a complete hierarchical netlist.

The flow's own `SYNTH_BLACKBOXES` is not used. It passes `--blackboxed-module` to read_slang, which keeps each instance's parameters on the cell but declares the black box with the default parameter values. `hierarchy` then truncates every port whose width depends on a parameter (warning `Resizing cell port`).

Because units are named by content, units of several tops can share one build folder. The elaborated text is deterministic for a given set of sources, but a change to the file list can renumber ports and reorder cells, so units whose logic did not change may still get new names and be synthesized again. The sources are tracked by content (`hier/<top>/sources.md5`), not by modification time, and so is the `UNITS` list (`hier/<top>/units.txt`). A unit's name does not change when a module below it becomes a unit, so its synthesis input is written again whenever its list of absorbed modules and black boxes changes, and only then. Without that, the parent's old netlist would still contain the new unit's logic and the module would be mapped twice.

Layout takes one unit at a time, so a unit should hold no more than about 40,000 standard cells of its own. The largest units are therefore cut at their submodules, which are listed in `UNITS` for that reason. Every module that was cut drives its outputs from registers. The table gives the own cells before the cuts from `make synth` on revision `15fe05e` and after them from `make synth` on revision `450b4ab`, whose RTL is the same.

| unit | own cells before | modules made units, own cells | own cells after |
| --- | --- | --- | --- |
| `crb_duc_carrier` | 110,607 | `crb_duc_halfband` 32,865, `crb_duc_x3` 63,371 | 21,289 |
| `crb_align` | 93,595 | `crb_align_gain_sum` 30,863, `crb_align_refine` 17,118, `crb_align_apply` 9,409 | 39,260 |
| `crb_corr_accum` | 77,106 | `crb_accum_scale` 29,064, `crb_accum_power` 9,766 | 39,060 |
| `crb_solver` | 63,672 | `crb_solver_work` 35,352, with its flip-flop memory `crb_ram_1r1w_array` 25,023 | 12,328 |
| `crb_lut_synth` | 42,128 | none | 42,128 |

Two units stay above the size, because their own logic has no submodule to cut at. The x3 interpolator (`crb_duc_x3`) is one module of 63,371 cells, and `crb_lut_synth` keeps 42,128 cells of its own next to its step and conversion units, which were units already.

Timed alone with the port budgets, every new unit meets setup at both corners, the least slack being +487.5 ps at WC in `crb_align_gain_sum`. Every one meets hold except `crb_solver_work`, whose working memory banks take address and enable pins from the unit's inputs, so it fails hold when timed alone as the cancellation unit does (Verification, Known failures).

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

`make equiv` proves that the units of the tree implement the same logic as the units that `make synth` last mapped, so that the synthesis and timing figures still describe the tree after changes that keep the logic. It elaborates revision `EQUIV_BASE` (default `4fb80ae`, whose RTL is that of the last synthesis figures) and the tree with `make -C syn hier`, both cut with the tree's `UNITS`, and pairs their units from the top down by instance name. A unit whose name is unchanged has the same text. The top's name carries no hash, so the top is always proved, and a proof from an earlier run in the same folder is taken only for the same top text. Every other pair is proved by `equiv.py` with yosys: both units flattened, the units below them kept as black boxes under their old names, `equiv_make`, `equiv_simple -seq 4`, `equiv_induct -seq 4` and `equiv_status -assert`. A unit passes only if yosys reports every `$equiv` cell proven.

Registers renamed since the base are listed in `equiv_renames.txt`, so that they are matched by their new names. An internal net whose bits are ordered differently in the two texts (an unpacked array written as a packed one), or one that differs only where no port can see it (the sign of a zero that an adder ignores), cannot be matched by name. Such nets that are known are listed per module in `equiv_unmatched.txt`, together with the child units that a proof must inline because those nets reach them. When a proof leaves only such nets unproven, and none of them is a port, it is run again with them left out of the matching, at most three more times, and the summary names them. Leaving a net out removes a match point and never an obligation, because every port is still matched and proved. A proof that runs past `--timeout` (two hours per unit) fails. The summary (`BUILD/equiv/summary.txt`) gives one line per unit.

## Layout

`make pnr` lays out every unit of the shipped design with the stock OpenROAD flow, starting from the synthesis netlists (`SYNTH_NETLIST_FILES`). The design has 7.35 million standard cells and 337 macros, far beyond what one flat run can place and route on this machine, so it is laid out bottom-up. A unit of at most `PNR_WHOLE_CELLS` (40,000) standard cells, counted with every unit below it, is laid out whole. A larger unit is laid out from its own netlist, and each of its child units is placed as a hard macro (a block) from the child's own layout. Every run goes through floorplan, automatic macro placement, tap cells and power grid, global and detailed placement, clock tree synthesis with timing repair, global route with timing repair, detailed route, fill and the final report, in which OpenRCX extracts the parasitics. A run whose layout is a block of a parent then writes its abstract with the flow's `generate_abstract` target.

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

The memory wrappers (`crb_ram_1r1w`, `crb_ram_1rw`) are linked rather than laid out as blocks, because registers of the parent drive their macro pins directly. Hold repair can close these flip-flop to macro paths, which fail at BC before placement, only when both ends lie in one layout. A wrapper holds little more than its macro, so a layout of its own would leave hold repair almost nothing to work with, and its pins have no timing of their own without the registers that drive them.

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

This run laid out the units in scope of revision `4fb80ae` at the 2.71267 ns clock, from unit netlists that `make synth` synthesized in the same build folder. The folder was new, so every unit was synthesized. The first three runs (`crb_stats`, `crb_band_split` and `crb_protect_chain`) started on the netlists of revision `478b639`, before the output clip of the last CFR stage and the clip counter of the chain registers were merged. Their units have the same names, and so the same elaborated text, at `4fb80ae`. The units whose names changed with the clip were laid out from the netlists of `4fb80ae` only: `crb_regs`, `crb_regs_chain`, `crb_cfr_peak_detect`, the new `crb_cfr_clip`, and `crb_cfr_rsqrt`, which is now a unit because the clip instantiates it besides the detector. Slack is in ps after routing, with extracted parasitics and the propagated clock. Cells are the standard cells of the unit and of every unit below it, after the flow's buffering and timing repair and without fill and tap cells, for routed units, and the synthesis count otherwise. Core area and utilization are those of the routed layout, or those of the floorplan rule for units that were not routed (utilization then counts the synthesis cell area and the macros). Run time is the wall-clock time of one flow run with two threads, including the time it was held. Peak memory is that of the largest step for routed units, and the resident size that the memory guard last saw for the runs ended by hand.

Three flow runs with two threads each ran at a time from 00:55, taken largest first from a queue into which the changed units were put first once their netlists were ready, with a deadline (`PNR_DEADLINE`) of 03:20. The machine has 8 cores and 23 GB and was shared with other engineers' simulation builds and, from 01:05 to 01:37, with the timing runs of `make synth` for the new revisions, at load averages of up to 13. A guard held (SIGSTOP) the youngest run when free memory fell under 3 GB or the running layouts held more than 17 GB, and resumed the oldest held run above 3.5 GB. Runs were held from 01:30 to 01:38 while the chain was timed, the last five minutes because of a flaw in the guard's resume rule that was then fixed. Three detailed routes of the largest units did not fit together. At 01:48 those of `crb_band_split` (9.7 GB), `crb_protect_chain` (6.5 GB) and `crb_stats` (5.0 GB and growing) left 1.8 GB, and at 02:29 those of `crb_cfr_peak_detect` (9.4 GB), `crb_regs` (7.6 GB) and `crb_cfr_clip` (4.4 GB) left 1.4 GB with all three runs held. Each time the youngest detailed route was ended by hand so that the other two could finish.

| unit | cells | macros | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) | peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_regs | 56,196 | 0 | 18,603.1 | 43.2 % | ended by hand at 02:31 in detailed route (10 % of the 0th iteration) to free memory, last stage completed: global route. Setup WC +675.8 ps and hold +25.8 ps after global route |  |  |  |  |  | 42.3 | about 7,600 |
| crb_stats | 44,107 | 0 | 13,692.4 | 44.4 % | ended by hand at 01:48 in detailed route (10 % of the 0th iteration) to free memory, last stage completed: global route. Setup WC +1.67 ps after clock tree synthesis and -4.78 ps (total -19.6 ps) after global route, on the saturation counters |  |  |  |  |  | 53.8 | about 5,000 |
| crb_cfr_peak_detect | 35,975 | 0 | 11,816.1 | 45.7 % | yes | 0 | 1,021.7 | 34.0 | 1,494.3 | 27.0 | 59.3 | 10,536 |
| crb_band_split | 35,251 | 0 | 11,455.0 | 45.1 % | yes | 0 | 1,068.2 | 31.1 | 1,454.1 | 23.8 | 78.9 | 10,388 |
| crb_protect_chain | 22,998 | 0 | 6,839.4 | 45.2 % | yes | 0 | 141.4 | 33.1 | 620.9 | 26.2 | 62.8 | 6,851 |
| crb_capture | 19,411 | 16 | 123,586.9 | 45.8 % | stopped at the deadline in detailed route (0th iteration 30 % done, 910 violations), last stage completed: global route. Setup +360.4 ps and hold +15.3 ps after global route |  |  |  |  |  | 25.6 |  |
| crb_dpd_branch | 19,386 | 4 | 9,053.8 | 41.7 % | stopped at the deadline in detailed route (1st iteration 20 % done, 3,282 violations), last stage completed: global route. Setup +572.5 ps and hold +26.6 ps after global route |  |  |  |  |  | 21.9 |  |
| crb_solver_newton | 17,204 | 0 | 5,168.3 | 44.8 % | started at 03:08 and stopped at the deadline at the start of detailed route, last stage completed: global route. Setup +407.8 ps and hold +25.0 ps after global route |  |  |  |  |  | 11.1 |  |
| crb_align_corr_lane | 16,252 | 0 | 4,497.7 | 44.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_pulse_gen | 16,024 | 1 | 5,312.0 | 43.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_oc_farrow | 15,482 | 0 | 4,297.4 | 44.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_align_farrow | 15,072 | 0 | 4,234.3 | 44.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_clip | 14,554 | 0 | 4,361.5 | 44.9 % | yes | 0 | 354.5 | 37.5 | 1,144.7 | 26.7 | 26.6 | 4,676 |
| crb_regs_adapt | 14,161 | 0 | 4,588.4 | 43.8 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_regs_chain | 14,386 | 0 | 4,494.5 | 46.0 % | yes | 0 | 296.0 | 38.8 | 1,110.5 | 28.1 | 37.2 | 5,156 |
| crb_dpd_mag | 12,597 | 0 | 3,552.6 | 44.7 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_oc_correct | 11,402 | 0 | 3,117.4 | 44.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_accum_lane | 8,820 | 0 | 2,431.5 | 44.5 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_band_rail | 8,289 | 0 | 2,529.5 | 43.7 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_cancel (2be049dd2f), without its pulse generators | 7,561 | 1 | 7,289.7 | 20.9 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_cancel (74e78fec98), without its pulse generators | 7,561 | 1 | 7,289.7 | 20.9 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_cancel (ff4155591a), without its pulse generators | 7,561 | 1 | 7,289.7 | 20.9 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_stats_power | 7,187 | 0 | 1,975.9 | 44.5 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_accum_basis_value | 6,867 | 0 | 1,907.9 | 39.4 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_solver_fmul | 5,922 | 0 | 1,737.9 | 44.5 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_solver_umul | 5,453 | 0 | 1,580.4 | 44.4 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_dpd_sum | 5,264 | 0 | 2,071.8 | 42.0 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_rsqrt | 5,138 | 0 | 1,455.5 | 44.9 % | yes | 0 | 1,213.5 | 58.2 | 1,692.2 | 32.1 | 12.9 | 2,218 |
| crb_duc_sincos | 5,011 | 0 | 1,344.5 | 44.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_adapt_seq | 3,837 | 0 | 9,914.2 | 5.6 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_axi_mem | 3,218 | 0 | 1,097.7 | 39.3 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_lut_synth_step | 2,856 | 0 | 867.6 | 41.3 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_solver_fadd | 1,996 | 0 | 637.1 | 43.7 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_solver_fix2sf | 1,154 | 0 | 418.1 | 43.5 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_lut_synth_conv | 659 | 0 | 222.1 | 42.2 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_ram_1rw | 505 | 8 | 55,368.7 | 49.0 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_adapt_own | 504 | 0 | 205.8 | 37.0 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_cfr_mem_port | 307 | 1 | 2,683.8 | 15.7 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_dac_port | 304 | 0 | 131.1 | 37.3 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_sat_counter | 190 | 0 | 70.0 | 41.1 % | not started, no time left before the deadline |  |  |  |  |  |  |  |
| crb_timing | 31 | 0 | 13.8 | 40.2 % | not started, no time left before the deadline |  |  |  |  |  |  |  |

Of the 41 units in scope, 6 routed with no router violation, no unrouted net and positive setup and hold slack at both corners: `crb_cfr_peak_detect`, `crb_band_split`, `crb_protect_chain`, `crb_cfr_clip`, `crb_regs_chain` and `crb_cfr_rsqrt`. Two were ended by hand in detailed route, three were stopped at the deadline, and the other 30 were not started, among them every unit with macros except `crb_capture` and `crb_dpd_branch`. `make pnr` therefore fails. `crb_cfr_peak_detect` and `crb_protect_chain` had not finished a layout on this machine before, and the detailed route of `crb_band_split`, which the kernel had killed for memory in its earlier run, completed at 10.4 GB. The routed units ended at 44.9 to 46.0 % utilization.

`crb_stats` misses setup at the new clock. Its saturation counters met setup at WC after clock tree synthesis with +1.67 ps, but after global route the worst path, from the command input `i_reg_cmd[39]` to `g_chain[3].g_carrier[3].g_sat[1].u_counter/count_r[30]`, had -4.78 ps (total -19.6 ps), where the run at 2.713 ns kept +0.045 ps. Its detailed route was ended because the unit could not have passed. `crb_regs` met setup after global route with +675.8 ps and was ended at 10 % of its first detailed route iteration, 49 minutes before the deadline. Clock tree synthesis of `crb_capture` left no hold violation this time (+25.1 ps after repair, +15.3 ps after global route), where part A of the 15 % run had left -96 ps at a capture buffer macro pin, but its layout was stopped in detailed route, so its hold at the macro pins after routing is not known.

#### Run of revision 3ef5aa1 at 2.713 ns

The run before this one laid out the units of revision `3ef5aa1` with the same floorplan rule at the old clock of 2.713 ns, on a machine at load averages of 19 to 32. It stopped its four largest runs by hand and did not start 19 units. The units that it routed and that this run did not lay out are listed below. Their figures were taken at 2.713 ns on the netlists of that revision, so they are not results at the current clock, and these units have no layout at 2.71267 ns. Every one of them routed with no router violation, no unrouted net and positive slack at both corners. Hold at BC into the pulse software copy macro of `crb_cfr_mem_port` (request register to chip enable pin) closed at +20.1 ps.

| unit | cells | macros | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) | peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_solver_umul | 5,438 | 0 | 1,564.6 | 45.2 % | yes | 0 | 520.9 | 65.6 | 1,235.0 | 33.0 | 9.1 | 2,192 |
| crb_duc_sincos | 4,800 | 0 | 1,334.5 | 44.4 % | yes | 0 | 1,137.2 | 42.9 | 1,504.4 | 31.4 | 12.9 | 2,138 |
| crb_dpd_sum | 5,715 | 0 | 1,922.6 | 46.8 % | yes | 0 | 1,113.7 | 43.3 | 1,515.0 | 31.3 | 11.3 | 2,479 |
| crb_dpd_mag | 3,887 | 0 | 1,077.9 | 45.4 % | yes | 0 | 408.5 | 64.6 | 1,191.7 | 32.0 | 10.0 | 1,896 |
| crb_axi_mem | 3,561 | 0 | 1,088.6 | 42.8 % | yes | 0 | 1,299.3 | 31.6 | 1,587.6 | 28.2 | 11.0 | 3,289 |
| crb_lut_synth_step | 3,200 | 0 | 856.6 | 45.5 % | yes | 0 | 644.4 | 34.1 | 1,312.9 | 24.2 | 8.6 | 3,382 |
| crb_solver_fadd | 2,042 | 0 | 625.1 | 46.1 % | yes | 0 | 910.0 | 38.7 | 1,412.1 | 28.7 | 7.8 | 1,666 |
| crb_solver_fix2sf | 1,253 | 0 | 412.2 | 46.6 % | yes | 0 | 1,201.6 | 35.2 | 1,572.1 | 28.1 | 8.4 | 3,242 |
| crb_lut_synth_conv | 745 | 0 | 215.7 | 46.5 % | yes | 0 | 1,276.6 | 32.2 | 1,607.8 | 26.4 | 11.6 | 1,209 |
| crb_cfr_mem_port | 587 | 1 | 2,667.8 | 16.9 % | yes | 0 | 1,637.0 | 36.6 | 1,774.6 | 20.1 | 13.3 | 1,296 |
| crb_dac_port | 417 | 0 | 126.1 | 44.1 % | yes | 0 | 1,516.4 | 89.5 | 1,710.7 | 54.1 | 10.2 | 1,143 |
| crb_adapt_own | 410 | 0 | 114.3 | 46.4 % | yes | 0 | 984.4 | 58.9 | 1,036.4 | 39.4 | 10.1 | 1,116 |
| crb_sat_counter | 223 | 0 | 67.4 | 46.8 % | yes | 0 | 1,452.5 | 56.8 | 1,682.6 | 41.0 | 7.7 | 1,088 |
| crb_timing | 41 | 0 | 12.7 | 48.9 % | yes | 0 | 1,755.1 | 41.7 | 1,830.1 | 31.1 | 7.4 | 941 |

#### Run at 15 % utilization

The run before the floorplan rule was made in two parts with the rules of `make pnr`, on unit netlists from `make synth` whose units in scope carry the same names, derived from their elaborated text, as those of the released RTL. Part A ran on revision `babb317` (the RTL of `90c21f1`), part B on revision `6b22115` with the settings above. Part B ran the units that part A had not routed, except the eight largest, each of which had needed 7 to 9.3 GB and more than two hours without finishing its detailed route in part A. Slack is in ps after routing, with extracted parasitics and the propagated clock. Cells are the standard cells of the unit and of every unit below it, after the flow's buffering and timing repair and without fill and tap cells, for routed units, and the synthesis count otherwise. Run time is the wall-clock time of one flow run with two threads, and peak memory is that of its largest step. The machine has 8 cores and 23 GB. In both parts it was shared with test builds, `.ci/run` and, in part A, a gate-level build of the reduced top, at load averages of 12 to 30.

Part A started the runs largest first, five to seven at a time, with a deadline of 09:55 for the first seven and 10:10 for later ones. None of the large units reached the end of detailed routing. The kernel killed the detailed route of `crb_dpd_branch` for memory when four detailed routes of 3.5 to 7.3 GB ran together, two units were stopped at the start of detailed route and three in clock tree synthesis or global route to free memory, and the two routes that were kept could not finish before their deadline. `crb_adapt_seq` failed in pin placement (3,223 pins against 2,588 positions at two-track spacing), which led to the one-track spacing of `PLACE_PINS_ARGS`.

Part B started at 10:22 with `crb_cfr_pulse_gen`, then the other units largest first, up to six runs at a time, with a deadline of 14:40. The detailed routes of units of 11,000 to 16,000 cells took 5.3 to 7.3 GB each. When five ran together beside the test builds, memory ran out: the kernel killed `crb_oc_farrow` once, and a guard that ends the youngest detailed route below 1 GB of free memory ended `crb_regs_chain` twice, `crb_oc_farrow` once more and `crb_accum_basis_value` once. `crb_regs_adapt` was held (SIGSTOP) in global route from 11:05 to 11:26 for the same reason, which its run time includes. `crb_accum_basis_value` was run again and `crb_regs_chain` a third time. At 14:10 the runs not yet started (two of the three cancellation variants and the capture grid `crb_ram_1rw`, 108 minutes in the earlier run) were left out, because none could finish before 14:40, and at 14:22 the four runs that could not finish either were stopped by hand to give the machine to `.ci/run`.

| unit | part | cells | macros | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) | peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_regs | A | 51,224 | 0 | stopped by hand at 09:00 in global route, to free memory and CPU for the runs further on; clock tree synthesis and its timing repair had completed | | no | | | | | | 109.8 | |
| crb_stats | A | 44,126 | 0 | stopped by hand at 09:00 in clock tree timing repair, setup WNS -319 ps (from -845 ps) on 2,824 counter flip-flops after clock tree synthesis | | no | | | | | | 109.8 | |
| crb_cfr_peak_detect | A | 35,178 | 0 | stopped by hand at 09:07 at the start of detailed route, so that the two detailed routes further on keep their memory | | no | | | | | | 115.2 | |
| crb_protect_chain | A | 23,310 | 0 | stopped by hand at 09:31 in detailed route (0th iteration 80 % done with 2,067 violations, 9.3 GB), because it could not finish before its deadline of 09:55 and its memory was needed | | no | | | | | | 98.7 | |
| crb_capture | A | 19,578 | 16 | stopped by hand at 09:00 after clock tree synthesis, which left -96 ps of hold at a capture buffer macro pin after repair | | no | | | | | | 108.2 | |
| crb_solver_newton | A | 17,204 | 0 | stopped by hand at 09:31 in detailed route (1st optimization iteration 50 % done with 1,625 violations, 7.2 GB), because it could not finish before its deadline of 09:55 and its memory was needed | | no | | | | | | 97.2 | |
| crb_dpd_branch | A | 16,303 | 4 | killed by the kernel for memory at 09:05 in detailed route (7.3 GB, first optimization iteration, 2,493 violations after the initial route) | | no | | | | | | 114.7 | |
| crb_align_corr_lane | A | 16,252 | 0 | stopped by hand at 09:07 at the start of detailed route, so that the two detailed routes further on keep their memory | | no | | | | | | 46.1 | |
| crb_cfr_pulse_gen | B | 16,660 | 1 | 15,392.1 | 15.5 % | yes | 0 | 480.6 | 43.6 | 1690.6 | 13.5 | 87.0 | 7,173 |
| crb_oc_farrow | B | 15,482 | 0 | killed in detailed route for memory twice (by the kernel at 11:03 at 5.7 GB, and by the memory guard at 12:31 in its second run); not run a third time, because a run takes about 75 minutes | | no | | | | | | 36.3 | |
| crb_align_farrow | B | 15,289 | 0 | 12,567.3 | 15.3 % | yes | 0 | 346.2 | 102.8 | 1144.9 | 48.1 | 75.6 | 6,858 |
| crb_regs_adapt | B | 15,697 | 0 | 13,642.7 | 16.1 % | yes, but setup WC slack -16.7 ps | 0 | -16.7 | 45.0 | 949.9 | 32.2 | 142.3 | 7,434 |
| crb_regs_chain | B | 12,455 | 0 | ended in detailed route by the memory guard at 11:10 and 12:25; its third run was stopped by hand at 14:22 in global route, because it could not finish before 14:40 and the machine was needed for .ci/run | | no | | | | | | 49.7 | |
| crb_oc_correct | B | 11,648 | 0 | 9,265.0 | 15.3 % | yes | 0 | 223.3 | 58.6 | 1093.3 | 37.5 | 54.4 | 5,399 |
| crb_accum_lane | B | 9,091 | 0 | 7,196.8 | 15.5 % | yes | 0 | 1046.7 | 21.9 | 1706.5 | 24.8 | 40.1 | 6,111 |
| crb_cfr_cancel (without its pulse generators) | B | 9,394 | 1 | 10,109.9 | 16.8 % | yes | 0 | 755.6 | 18.8 | 962.1 | 5.9 | 66.4 | 5,219 |
| crb_cfr_cancel (without its pulse generators) | A, B | 7,561 | 1 | not started in either part | | | | | | | | | |
| crb_cfr_cancel (without its pulse generators) | A, B | 7,561 | 1 | not started in either part | | | | | | | | | |
| crb_stats_power | B | 7,489 | 0 | 5,846.7 | 15.6 % | yes | 0 | 1143.1 | 36.1 | 1726.0 | 26.6 | 86.2 | 3,736 |
| crb_accum_basis_value | B | 6,867 | 0 | ended in detailed route by the memory guard at 12:24; run again from 13:32 and stopped at the deadline of 14:40 in detailed route | | no | | | | | | 67.8 | |
| crb_solver_fmul | B | 6,066 | 0 | 5,134.9 | 15.5 % | yes | 0 | 493.8 | 43.5 | 1222.9 | 26.7 | 78.2 | 4,195 |
| crb_solver_umul | B | 5,601 | 0 | 4,651.5 | 15.5 % | yes | 0 | 551.9 | 50.3 | 1238.3 | 31.6 | 67.4 | 3,612 |
| crb_duc_sincos | B | 5,095 | 0 | 3,974.7 | 15.5 % | yes | 0 | 1251.6 | 57.2 | 1598.1 | 30.9 | 74.3 | 2,820 |
| crb_dpd_sum | B | 5,643 | 0 | 5,338.0 | 16.8 % | yes | 0 | 1042.2 | 44.9 | 1498.3 | 28.0 | 98.8 | 4,645 |
| crb_dpd_mag | B | 4,170 | 0 | 3,316.7 | 15.5 % | yes | 0 | 523.3 | 63.6 | 1247.7 | 30.0 | 53.0 | 5,876 |
| crb_adapt_seq | B | 3,705 | 0 | placed its pins one track apart and was stopped at the deadline of 14:40 in detailed route (30 % of an optimization iteration, 90 violations) | | no | | | | | | 83.2 | |
| crb_axi_mem | B | 3,215 | 0 | started at 14:03 and stopped by hand at 14:22 in global placement, because it could not finish before 14:40 and the machine was needed for .ci/run | | no | | | | | | 18.3 | |
| crb_lut_synth_step | B | 2,856 | 0 | started at 14:06 and stopped by hand at 14:22 in floorplan, for the same reason | | no | | | | | | 13.7 | |
| crb_solver_fadd | B | 1,996 | 0 | started at 14:08 and stopped by hand at 14:22 in floorplan, for the same reason | | no | | | | | | 9.9 | |
| crb_solver_fix2sf | A | 1,287 | 0 | 1,200.0 | 16.3 % | yes | 0 | 1203.0 | 30.9 | 1572.7 | 26.1 | 33.7 | 1,684 |
| crb_lut_synth_conv | A | 783 | 0 | 611.6 | 17.2 % | yes | 0 | 1283.6 | 35.1 | 1604.8 | 28.1 | 23.1 | 1,318 |
| crb_ram_1rw | A | 505 | 8 | stopped by hand at 09:36 in global placement, because its run (108 min in the earlier run) could not finish before the deadline of 10:10; left out of part B for the same reason | | no | | | | | | 20.9 | |
| crb_cfr_mem_port | A | 684 | 1 | 2,783.4 | 16.4 % | yes | 0 | 1673.1 | 38.8 | 1791.8 | 23.8 | 27.8 | 1,338 |
| crb_dac_port | A | 453 | 0 | 320.4 | 18.8 % | yes | 0 | 1669.0 | 41.7 | 1789.3 | 30.7 | 22.1 | 1,197 |
| crb_adapt_own | A | 434 | 0 | 291.2 | 19.0 % | yes | 0 | 984.2 | 58.3 | 1036.6 | 38.8 | 20.9 | 1,192 |
| crb_sat_counter | A | 233 | 0 | 185.9 | 17.3 % | yes | 0 | 1526.9 | 55.3 | 1714.0 | 40.1 | 17.3 | 1,150 |
| crb_timing | A | 42 | 0 | 34.0 | 18.7 % | yes | 0 | 1753.5 | 41.7 | 1829.3 | 31.2 | 9.0 | 989 |

Of the 37 units in scope, 18 were routed with no router violation, no unrouted net and positive setup and hold slack at both corners, 7 in the first part and 11 in the second. `make pnr` therefore fails.

Three findings of that run led to the floorplan rule. `crb_regs_adapt` routed with no violation but missed setup by 16.7 ps at WC, on a core laid out at 16 % utilization. In part A the counters of `crb_stats` missed setup by up to 845 ps after clock tree synthesis, with 2,824 failing endpoints, and repair had brought that to -319 ps when the run was stopped. Before placement both units meet setup, so the paths most likely grow with the distances of a sparse core. Clock tree synthesis of `crb_capture` left a hold violation of 96 ps at a pin of a capture buffer macro after repair. Memory, not the flow, stopped most of the remaining units: a detailed route at 15 % utilization takes 5 to 9 GB for 11,000 to 23,000 cells.

Hold at BC on flip-flop to memory macro pins, which fails by up to 2.3 ps before placement, closes after clock tree synthesis, repair and routing wherever it was laid out:

| macro | path | hold BC after routing | unit and run |
| --- | --- | --- | --- |
| `fakeregfile_128x64`, pulse memory | write register to write mask pins (worst of every path into the macro) | +13.5 ps | `crb_cfr_pulse_gen`, 15 % run, part B |
| `fakeram7_256x32`, pulse software copy | register to macro pins | +23.8 ps | `crb_cfr_mem_port`, 15 % run, part A |
| `fakeram7_256x32`, pulse software copy | request register to address and data pins | +20.6 ps | `crb_cfr_mem_port`, earlier run |
| `fakeregfile_128x64`, stage delay line | write address register to address pins | +7.0 ps | `crb_cfr_cancel` (8a8e5ae575), 15 % run, part B |
| `fakeregfile_128x64`, stage delay line | unit input (the stage's sample register, 20 ps budget) to data pins | +5.9 ps | `crb_cfr_cancel` (8a8e5ae575), 15 % run, part B |
| `fakeregfile_128x64`, stage delay line | write address register to address pins | +20.2 ps | `crb_cfr_cancel`, earlier run |
| `fakeregfile_128x64`, stage delay line | unit input to data pins | +14.1 ps | `crb_cfr_cancel`, earlier run |
| `fakeram7_256x32`, LUT banks | register to macro pins | not routed | `crb_dpd_branch`, killed in detailed route in part A, not run in part B |
| `fakeram7_2048x39`, capture buffers | register to macro pins | +35.1 ps worst hold of the grid unit alone; -96 ps left after clock tree synthesis of `crb_capture` | `crb_ram_1rw` grid, earlier run; `crb_capture`, part A |

The pulse generator, whose paths into the pulse memory gave the worst hold before placement (-2.3 ps on the write enable), closes at +13.5 ps at BC and +51.4 ps at WC after routing, with the worst path into the write mask pins. The flip-flop to macro hold failure of `make synth` is therefore closed by layout in every unit that holds the CFR stage memories, but the assembled stages are not laid out.

#### Earlier run

The run before it, on the netlists of revision `f7adb87` with `crb_cfr_cancel` made a unit, two runs at a time and smallest first, routed these units. Units marked * were run with a hold margin of 10 ps. `crb_ram_1r1w` and the `fakeram7_256x32` variant of `crb_ram_1rw` are single-macro units, which the scope no longer lays out on their own.

| unit | cells | macros | core area (um2) | utilization | routed | router DRC | setup WC | hold WC | setup BC | hold BC | run time (min) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| crb_ram_1r1w (fakeregfile_128x64) * | failed in clock tree synthesis (exit 2), last stage completed: placement | | | | no | | | | | | 2.4 |
| crb_ram_1rw (fakeram7_256x32) | failed in clock tree synthesis (exit 2), last stage completed: placement | | | | no | | | | | | 2.3 |
| crb_timing | 42 | 0 | 34.0 | 18.6 % | yes | 0 | 1755.1 | 40.8 | 1829.7 | 30.7 | 3.6 |
| crb_sat_counter | 223 | 0 | 185.9 | 16.7 % | yes | 0 | 1448.3 | 70.7 | 1677.7 | 47.2 | 4.0 |
| crb_adapt_own * | 409 | 0 | 291.2 | 18.2 % | yes | 0 | 986.3 | 58.3 | 1037.5 | 39.7 | 12.8 |
| crb_dac_port | 417 | 0 | 320.4 | 17.5 % | yes | 0 | 1493.6 | 75.8 | 1693.9 | 47.7 | 4.0 |
| crb_cfr_mem_port | 583 | 1 | 2,783.4 | 16.2 % | yes | 0 | 1632.4 | 37.0 | 1773.4 | 20.6 | 5.3 |
| crb_ram_1rw (4 x 2 fakeram7_2048x39) * | 1,188 | 8 | 180,745.7 | 15.1 % | yes | 0 | 911.7 | 64.1 | 1418.3 | 35.1 | 108.3 |
| crb_lut_synth_conv * | 717 | 0 | 611.6 | 16.3 % | yes | 0 | 1272.7 | 11.3 | 1606.5 | 15.8 | 16.1 |
| crb_solver_fix2sf | 1,227 | 0 | 1,200.0 | 15.9 % | yes | 0 | 1206.8 | 36.6 | 1574.4 | 27.9 | 9.4 |
| crb_solver_fadd | 2,041 | 0 | 1,833.7 | 15.7 % | yes | 0 | 951.1 | 49.4 | 1429.5 | 29.9 | 8.6 |
| crb_lut_synth_step | 3,196 | 0 | 2,369.8 | 16.5 % | yes | 0 | 645.5 | 35.0 | 1308.0 | 25.7 | 12.4 |
| crb_axi_mem | 3,568 | 0 | 2,840.7 | 16.5 % | yes | 0 | 1278.8 | 42.8 | 1577.3 | 32.2 | 12.6 |
| crb_adapt_seq | stopped on request, last stage completed: floorplan | | | | no | | | | | | 1.5 |
| crb_dpd_mag | stopped on request, last stage completed: netlist read | | | | no | | | | | | 0.5 |
| crb_cfr_cancel (one of three variants, without its pulse generators) | 9,230 | 1 | 10,109.9 | 16.6 % | yes | 0 | 832.6 | 37.3 | 963.5 | 14.1 | 28.6 |
| crb_cfr_pulse_gen | stopped on request, last stage completed: global route | | | | no | | | | | | 28.2 |

#### Units above the scope

These units are not laid out on this machine. Cells are counted with every unit below them, from the synthesis of revision `4fb80ae` that this run used (`scope.json`).

| unit | cells | macros |
| --- | --- | --- |
| crb_out_cond | 74,608 | 0 |
| crb_lut_synth | 83,430 | 0 |
| crb_protect | 95,499 | 0 |
| crb_duc_carrier | 120,629 | 0 |
| crb_solver | 132,060 | 3 |
| crb_cfr_stage (a5479711a7) | 173,650 | 10 |
| crb_cfr_stage (0091a51e4f) | 173,650 | 10 |
| crb_cfr_stage (f7734a06c0) | 204,474 | 10 |
| crb_dpd_actuator | 276,342 | 48 |
| crb_align | 383,644 | 0 |
| crb_duc | 485,872 | 0 |
| crb_corr_accum | 806,394 | 6 |
| crb_tx_chain | 1,425,716 | 78 |
| crb_adapt_engine | 1,449,535 | 25 |
| crb_dfe_top | 7,351,858 | 337 |

## Limits

Constants are not propagated across unit boundaries, so a port tied off in a parent still drives logic in the child. ABC maps a parent without the arrival times at its children's outputs. Cell counts are those of synthesis, before `repair_design` adds buffers.

Hold into the top's own registers is timed from the port models' clock-to-output delay, not from the earliest output arrival of the children, and the summary does not compare the two. In `make synth` of revision `450b4ab` the earliest output of any child leaves at 35.3 ps at BC, and the earliest modelled path reaches a register of the top at 29.8 ps with the model's clock-to-output delay included, so the check was conservative in that run.

A block is fixed once its run has ended. A parent times the paths into and out of each block through the block's timing models but cannot repair a path inside a block, and a block that fails timing at its pins inside a parent needs a new run of its own. A parent routes over its blocks on its top layer only, which runs in one direction, so every wire to a block pin that faces another block or a far port runs through the gaps between blocks, and a parent with many block pins (`crb_regs`, 4,096 block pins and 4,527 ports) depends on the halo rule under Floorplan for its global route. Whole units route on four layers (M2 to M5), which leaves the dense whole units less routing room than the six layers of the flow's default. Two units keep more than 40,000 cells of their own after the cuts of Units, because their logic has no submodule to cut at (`crb_duc_x3` with 63,122 and `crb_lut_synth` with 42,128 cells), and each is one flat run for its own cells, with memory and run time to match. A unit whose core follows its macros or its pins rather than its cells (`crb_adapt_seq`, `crb_cfr_mem_port`) is laid out larger than it would be inside a floorplan of the block, with longer wires between its pins and its cells.
