# Mutants

A mutant is a deliberate bug in the RTL. We plant one fault on one line, run the test that should notice it, and count the mutant as killed when that test fails. The mutants measure the tests, not the design. They are never part of the product: no define, parameter or switch in `rtl/` turns one on, and each mutant is applied only to a copy of the design under `build/mutants/<id>/`.

The set is 30 faults drawn once with `shuf` across the units, half on control lines and half on datapath lines. Seventeen more were planted by hand (see below). They are kept in `table.tsv`, which is committed before any mutant is run. A row leaves the table only when its mutant does not build or its line is gone, and later draws only add rows.

## Table

| Column | Meaning |
| --- | --- |
| id | Mutant name, `m001` upwards, never reused |
| unit | Unit from `units.tsv` |
| file, line | RTL line that is changed |
| class | `control` or `datapath` |
| operator | Fault operator, see below |
| old, new | The whole line before and after, without indentation |
| test | Make target that must fail with the fault in place, or for a mutant proven equivalent the target that runs its proof |

## Drawing

`units.tsv` lists, per unit, its RTL files (a glob), its test target, a line class and whether the unit runs in CI. The class is `auto`, or `control` or `datapath` to force one class on a whole file.

A candidate line is a statement line where at least one operator applies. Comments, declarations, module and function headers, generate `if` and `for` lines, elaboration checks and everything inside `ifndef SYNTHESIS` or assertion blocks are left out. With `auto`, a line is control when the register it assigns, or a name in its expression, is a state, counter, pointer, handshake or similar flag (`valid`, `ready`, `state`, `count`, `ptr`, `last`, `abort` and so on), or when the expression is pure flag logic. Every other line is datapath.

| Operator | Fault |
| --- | --- |
| relational | `<` and `<=`, `>` and `>=`, `==` and `!=` swapped |
| arithmetic | `+` and `-` swapped |
| logical | `&&` and `\|\|` swapped |
| bitwise | `&` and `\|` swapped |
| constant | a literal n becomes n+1 (modulo its width when sized) |
| negation | one `!` or `~` dropped |
| reset-value | `1'b0` and `1'b1` (or `'0` and `'1`) swapped in the reset branch of a control register |
| stuck-condition | the condition of an `if` replaced by `1'b1` or `1'b0` |

Operators do not touch nonblocking assignments, part-select ranges or cast widths, because a change there would not build. The control and datapath lines are shuffled separately by `shuf`, each from a fixed byte stream made by hashing the seed name (`ladoga-mutants` by default), so the same RTL always gives the same draw. Each drawn line then gets one of its faults, picked by `shuf` from a stream seeded with the file and the line text.

```
scripts/mutants_draw.py                 # new table of 30, or top the table up to 30
scripts/mutants_draw.py --count 4       # add 4 rows with new ids
scripts/mutants_draw.py --list          # show the candidate lines only
scripts/mutants_draw.py --prune build/mutants/results.tsv
```

`--prune` removes the rows that ended as `no-build` or `line-gone` in a run, and a following plain draw tops the table up again. Lines that already have a row are never drawn twice.

## Running

`make mutants` runs every row of the units with `ci` set to `yes`, as many at a time as the machine has cores (`MUTANT_JOBS`), those of the longest tests first. The script copies the repository (without `build/` and `.git`) to `build/mutants/<id>/`, finds the old text, writes the new text and runs `make BUILD_DIR=build <test>` in the copy.

A test that already fails unmutated would kill every mutant, so each test target must pass on the unmodified design first. When `make test` has run on the same sources, its results are taken as those clean runs. It leaves each target's exit code and seconds in `build/logs/`, and `build/logs/tree.digest` with the digest of the sources once every target has finished. Otherwise, and for the equivalence targets, which `make test` does not run, the script runs the target once on an unmodified copy. The wall-clock limit per mutant is three times the clean run, at least 120 s.

The simulator builds dominate the run time (the channel buffer's testbench compiles for minutes and simulates for a second), so a copy starts from the builds of `make test`. The script copies the object folders that its targets use into the copy's `build/`, and `verilator_incremental.py` stands in for Verilator there. It verilates, puts back the old timestamps of the generated files that came out unchanged and lets make recompile the rest. A one-line fault usually changes one to three of the generated files. When the Verilator command or a generated makefile has changed, everything is rebuilt. The copies therefore build with the same flags as `make test`, coverage counting included, and with the same `BUILD_JOBS`, because Verilator groups the generated files into one compile per build job. On the loaded machine where this was measured, a channel-buffer mutant took 14 s against 953 s for a clean `make test-chan-buf`, and the lane mutants 250 to 300 s against 584 s for `make test-lane`.

`kill_cases.tsv` names, for a mutant whose test has several parts, the part that fails first with the fault in place: one build of a unit test (`mutant-case-chan-buf-small`, for example) or one lane test (`mutant-case-lane-<test>`). These targets are in `tb.mk`. The case runs first, and a mutant that survives it is run against its whole test before it is called a survivor. Every run stops at the first failed check that the testbench prints (`<unit>: cycle <n>: ...`), because the testbench fails at its end once a check has failed. The whole tests still run on the unmutated design in `make test`.

| Column | Meaning |
| --- | --- |
| id | Mutant from `table.tsv` |
| case | Make target that runs the part of the unit test that kills the mutant first |

```
make mutants                                    # CI units
make mutants MUTANTS_ARGS="--all"               # every row
make mutants MUTANTS_ARGS="m004 m017 --keep"    # chosen rows, keeping their build folders
```

The old text is normally found on its own line. When edits above it have moved it, the script looks for the whole line elsewhere in the file, and if it occurs there exactly once, that line is mutated and the run reports the mutant as moved. Only a line that is absent, or occurs more than once, ends as `line-gone`.

| Status | Meaning | Counts as a kill |
| --- | --- | --- |
| killed | The test failed, by its checks, an assertion or its cycle watchdog | yes |
| survived | The test passed with the fault in place | no |
| waived | Survived, and listed in `waivers.tsv` | no, accepted |
| equivalent | Survived, and proven equivalent in `equivalent.tsv` | no, accepted |
| no-build | The simulator build failed | no, the row is removed |
| timeout | The wall-clock limit ran out | no |
| line-gone | The old text is absent from the file, or occurs more than once | no, the row is removed |

A test is taken to have started its simulation when the build prints its `run <name>` line (see `run_tb` in the Makefile). A failure before that line is `no-build`. The results go to `build/mutants/results.tsv`, with the line that was actually changed and the waiver or proof of each accepted survivor. The last lines read, for example:

```
mutants: 25 killed, 0 survived, 2 waived, 2 equivalent, 0 no-build, 0 timeout, 0 line gone, 1 moved, 0 not run (test fails unmutated)
mutants: PASS
```

The target fails when any row of a CI unit ends in anything other than killed, waived or equivalent.

## Survivors

A survivor gets a new or stronger test, or a proof with eqy or mcy that the faulty line is equivalent to the original. At most two survivors may be waived, each in `waivers.tsv` with a written reason.

`scripts/mutants_equiv.py` proves one mutant with eqy. The gold design is the mutant's module (the file's stem) elaborated by `read_slang` from the design file list `rtl/ldg.f` at its default configuration, with assertions left out (`SYNTHESIS` defined). The gate design is the same with the one line changed. The RAM wrappers are kept as black boxes, so their port signals are compared instead of the arrays behind them. The script passes only when eqy reports PASS, and it stops eqy after ten minutes.

```
scripts/mutants_equiv.py m034                          # work folder build/mutants-equiv/m034
scripts/mutants_equiv.py m034 --out build/equiv --timeout 900
```

A proven mutant gets a row in `equivalent.tsv` with its id, the method and the command that proved it. The run script then reports that mutant as `equivalent` when it survives. A proof holds for the RTL it was run on, so it is run again whenever the module or anything it instantiates changes, and the row is dropped if it no longer passes.

A module whose hierarchy is too large for eqy can be proven on its own with `dv/mutants/equiv_scoped.py`. It elaborates the module with `read_slang --keep-hierarchy`, turns every submodule instance into ports of the module (`expose -evert`), so that the submodules' outputs are inputs shared by both designs and their inputs are outputs that must match, and proves the two designs equal with Yosys's `equiv_make`, `equiv_struct`, `equiv_simple` and `equiv_induct`. Registers pair up by name, so a proof that leaves no `$equiv` cell unproven holds at every depth. `equiv_struct` pairs the cells that both sides share before any SAT call, because `equiv_simple` alone tries to match two copies of every multiplier and shifter by SAT (in `ldg_lane_post` it was still on one multiplier's outputs when it was stopped after five minutes). Each pair it makes is one more `$equiv` cell to prove, so a wrong pair can only leave the proof unproven. Multiplexers are paired forwards only, since a backward pair on a mutated compare would join two select signals that differ while the multiplexer outputs are equal. The script also runs in a mutant's copy, where the file holds the new text, by putting the old text back for the gold design. `make mutant-equiv-<id>` runs it, and a mutant proven this way names that target as its test, so `make mutants` runs the proof in the mutant's copy and reports the mutant as equivalent.

A unit's share of the table joins CI (its `ci` column becomes `yes`) in the same change in which its own tests first pass.

## Rows planted by hand

Rows m039 to m055 were not drawn. They were planted by hand, with the same operators, on behaviours that no drawn row reached: table entries, rounding and saturation edges, counts at their limits, the register decode, the channel normalization and ring wrap. Each was first run against the unit test as it stood. Those that survived got a stronger test, written from the specification, or a proof of equivalence, and stay in the table as its check. m052 got neither and is not in the table (see below).

| id | fault | survived the earlier test | killed by |
| --- | --- | --- | --- |
| m039, m040 | one entry of the reciprocal and of the inverse-square-root table one LSB high, at addresses that no input of the test reached | yes | the sweep over every address of both tables |
| m041 | a write to the word after the bit-order table lands on its first word | yes | the register reads after the writes to unmapped offsets |
| m042, m043 | a weighted symbol of exactly 32767 or -32768 counted as saturated | yes | the `edges-symbols` job of the output test |
| m044 | a precoded part of exactly 32767 counted as saturated | yes | the `edges-downlink` job |
| m045 | the output saturation count wraps to zero instead of holding at 65535 | yes | the `saturating-llr` and `saturating-downlink` jobs |
| m046 | the SINR mean wraps instead of saturating at 2^32 - 1 | yes | the `saturating-llr` job (16 x 33 REs) |
| m047 | the channel normalization rounds at bit 3 with 5 instead of 4 | no | the channel-buffer test |
| m048 | an aligned component of exactly -32768 counted as saturated | no | the ingress test |
| m049 | the aligned regularizer is dropped at a shift of exactly -16 | no | lane test `full_scale` |
| m050 | the reorder output ring wraps one entry early | no | the reorder test |
| m051 | the ingress's framing and tag error counts wrap to zero past 65535 instead of holding there (both counts share the saturating add) | yes | the ingress cases `saturating_framing` and `saturating_tags`, each on its own |
| m053, m054 | the lane's exponent clamp also taken at exactly 127 or -128 | yes | none, proven equivalent (see below) |
| m055 | the lane's smallest lead over a bundle also replaced by an equal lead | yes | none, proven equivalent (see below) |

## Loop bound one past the end

m018 moves the bound of a `for` loop over a fixed-size vector one step past its end, in `ldg_ingress` (the loop over the two job slots that clears the done bits of empty slots). The language standard makes it equivalent to the original. A read of a vector element past its end returns X (0 for a 2-state type), a write past the end is ignored, and an `if` whose condition is X or 0 runs no branch (IEEE 1800-2017, clauses 7.4.6, 11.5.1 and 12.4). In the extra step `s = 2` the condition `!job_i[2].valid && !abort_i.slots[2]` is X, so no branch runs, and the writes `re_done_q[2]` and `chan_done_q[2]` would be ignored in any case.

So no test can kill it by behavior that the standard defines. The unit test used to, only because Verilator reads a fixed random value past the vector and writes bit 0 in place of bit 2. It is proven equivalent instead with `dv/mutants/equiv_scoped.py`. The proof's SAT model takes each X constant that the frontend produces for the reads past the end as 0, so it runs the branch, whose only writes are the dropped ones past the end, and nothing changes either. The same proof fails, with two cells unproven, for a loop that stops one slot early.

| mutant | module | `$equiv` cells proven | time |
| --- | --- | --- | --- |
| m018 | `ldg_ingress`, 4 submodule instances cut out | 15,711 | 6 s |

## Boundaries that give the same value

m053 and m054 move the bounds of `clamp_exp` in `ldg_lane_post` onto the limits themselves. At exactly 127 the clamped branch returns 127 and the plain branch returns the value, which is 127, and the same holds at -128. m055 lets an equal lead replace the bundle's smallest lead `lead_min`, which leaves it unchanged. No test can tell any of the three from the original, and each is proven equivalent with `dv/mutants/equiv_scoped.py`. As a check of the method, the same proof fails for a clamp at 128 (16 cells unproven), at -129 (16) and for a lead kept when it is larger (6).

| mutant | module | `$equiv` cells proven | time |
| --- | --- | --- | --- |
| m053 | `ldg_lane_post`, 8 submodule instances cut out | 1,032 | 3 s |
| m054 | `ldg_lane_post`, 8 submodule instances cut out | 1,032 | 3 s |
| m055 | `ldg_lane_post`, 8 submodule instances cut out | 1,000 | 1 s |

## LLR pack keep, equal only beside the demapper

m052 was tried and left out of the table. It changes the keep flag of the LLR formatter's pack from `<` to `<=`, so each active layer keeps the unit just past its last one, and every inactive layer keeps its unit 0. The extra unit moves down by its own layer's gap and ends where the next layer's first unit ends, or past the RE's bytes after the last layer, and the compactor ORs the two. The demapper writes zeros into every unit past a layer's modulation and into every inactive layer (`ldg_demap_layer`), so the OR changes no bit at the ports, and no test at the ports can kill it. Its scoped proof stops in elaboration at the RAM macro behind the formatter's queue, which `rtl/ldg.f` does not list, and could not pass in any case, because with the pack cut out it compares the keep flags at the pack's inputs, and those differ. A proof would need the demapper and the rule that a slot's job fields hold while its REs are in flight. With neither a kill nor a proof, and no waiver, the row would only fail `make mutants`, so it is listed as a known issue instead.

## Rows that left the table

| id | reason | replaced by |
| --- | --- | --- |
| m024 | Its line in `ldg_lane_resid` was rewritten for the shared complex multiplier | m033 |
| m001 | The channel buffer's `if (!read_q.table_row)` became per-group selects on registered copies of the row kind, so the `if` is gone | m034 to m037 |
| m006 | The LLR formatter's one `joined` assignment became one per 128-bit slice, and its waiver went with it | m034 to m037 |
| m012 | The job engine's loop that matched start-of-job beats to loaded jobs is gone, since a job's cycles now count from the first beat that the ingress takes, and its proof went with it | m034 to m037 |
| m013 | The job engine's `started_q` is gone for the same reason | m034 to m037 |
| m034 | Drawn on the demapper layer's LLR pack, its index past the end of `x_q` does not build | m038 |

A row also follows its line when the line keeps its statement and its faulty token and only another name in it changes. m003 and m031 did so when the demapper's reciprocal RE count became one register copy per four layers.
