# Code coverage

The benches of the suites in `COV_SUITES` are built with Verilator `--coverage-line --coverage-user` as their ordinary builds, so `make test` runs them once and the same runs give the coverage. The module `crb_coverage_dump` is bound into every one of those bench tops. Its `final` block writes the coverage of that model to a file of its own in the folder named by `CRB_COVERAGE_DIR`, because the C++ benches do not write coverage themselves and some of them build several models in one process. The file is named after the test and seed on the command line. Without `CRB_COVERAGE_DIR` nothing is written. `make test` gives each suite the folder `$(BUILD)/results/coverage/<suite>`.

| suite | builds with coverage |
| --- | --- |
| oc-unit | one |
| dpd-unit | 12, 3 and 1 branches |
| accum-unit | one |
| solver-unit | one |
| cfr-unit | stage 0 with 8 generators, stage 2 with 2 generators |
| tb-test | reduced top level (2 chains, 2 carriers, 3 stages, 2 generators, 3 branches) |
| stats-test | the same reduced build |
| cfr-unit-macros, dpd-unit-macros, accum-unit-macros, solver-unit-macros | the builds of their unit suites again, with `CRB_ASAP7_MACROS` and the macro models |
| ram-unit-macros | the RAM wrappers alone on the macro models |
| tb-test-macros | the reduced top level with `CRB_ASAP7_MACROS` and the macro models |

`make coverage` depends on `make test` and then only reads the data and writes the report.

## Build cost

Coverage adds a counter to every block and a registration call for every point. The registration calls of the reduced top land in one cold function of about 17,000 calls, and the counters make the clocked logic one function of about 10,500 lines. g++ at -O2 took 880 s on the first and did not finish the second in 14 minutes, so the builds keep the cold files at -O0 (`OPT_SLOW`, with -O2 given through `OPT_FAST` rather than `-CFLAGS`) and split functions at 1,000 statements (`--output-split-cfuncs 1000`, part of `COV_VFLAGS_ADD`).

## Measures

The files are merged with `verilator_coverage --write`. `dv/coverage/coverage_report.py` keeps the points of files under `rtl/`, removes the excluded ones and merges each source location over its instances, parameter sets and builds, so a point counts as reached when any instance in any build reached it. Every model writes its data when its bench ends, so a failing test adds the code it reached before it failed. Verilator places points in procedural code (always blocks, functions and tasks) and on the arms of `?:` operators, continuous assignments included. It places none on a continuous assignment itself, on an instance or on code in a generate branch that no build elaborates.

| measure | definition |
| --- | --- |
| lines | Every source line that a point of `--coverage-line` spans (the `S` field, or the decision line for an arm with no statements). A line is reached when every point that spans it has a nonzero count. This is the rule of `verilator_coverage --annotate --annotate-min 1`, whose summary must give the same total. |
| branches | Every decision arm among the `--coverage-line` points, that is every point whose comment is `if`, `elsif`, `else`, `case`, `cond_then` or `cond_else`. Verilator 5.052 files `?:` arms and the last `if`/`else` pair of a chain under the branch type, and case items and the leading arms of an `if`/`else if` chain under the line type, so both types are read. |
| cover points | Every `cover property` in `rtl/`, named by its label. Instances and builds are merged per label. |

Verilator 5.052 never counts an `if`, `else if` or `case` arm that leaves its function with `return`, even when the arm is taken. A clamp function of that form, driven past both limits 245 times, reported zero for both arms. Such arms stay in the figures as not reached, so the figures are a lower bound, and `uncovered.txt` marks each of them.

## Checks

The run passes when every one of these holds:

- every suite of `COV_SUITES` has a result line with no failure and at least one data file,
- lines and branches each reach 90 % over the whole RTL,
- every file under `rtl/` that holds a module gave points or is excluded whole,
- every line range of `exclusions.txt` lies inside its file and removes a point,
- the cover points in the RTL and those of the table in the verification chapter, section Test plan, Cover points, are the same set, each label is defined once and each sits in the module that the table names,
- every cover point was reached, unless `dv/tests/known_issues.txt` lists it as `cover|<label>|<reason>`, in which case the report shows it as not reached with that reason,
- every `cover` entry of the known-issues list names a cover point of the table that was not reached, so an entry whose point a test now reaches fails the run until it is removed.

A missing data folder, result file, report section or table fails the run.

## Exclusions

`dv/coverage/exclusions.txt` lists one exclusion a line: a file or pattern under `rtl/`, the lines, and the reason. The lines are `N-M` (points whose decision or block starts in that range), `all` (a file that no build elaborates, or one with no procedural code and so no point) or `synthesis-off` (every region between `` `ifndef SYNTHESIS `` and its `` `endif ``). Exclusions apply to lines and branches only, never to cover points. A line range must lie inside its file and remove at least one point, or the run fails. Ranges must be moved with their code, because a range that still removes some point after its code has moved is not detected.

The lines between `` `ifdef CRB_ASAP7_MACROS `` and `` `else `` in the RAM wrappers are never compiled in simulation, so they hold no point and are not listed. Only the grid modules that they instantiate are listed, as whole files.

## Results

The report is written to `$(BUILD)/coverage/report.txt`, with every point never reached in `uncovered.txt`, the merged data in `merged.dat` and `filtered.dat`, and annotated sources in `annotate/`. For each cover point it gives the count and the tests that reached it. The run ends with one `N passed, N failed` line, which also goes to `$(RESULT_FILE)` when it is set.

Not run under coverage: cfr-target and cfr-bound (their own plain build), the shipped-size top-level runs (tb-smoke, stats-smoke, tb-throughput, adapt-target, adapt-target-seed2, adapt-target-wiener), duc-spectrum (a run of the reduced build outside `COV_SUITES`, which writes no data), model-test, the table checks and the mutant and proof targets.
