# Mutants

The mutants are deliberate test bugs. Each row of `mutants.tsv` changes one line of a unit's RTL, and we check that the row's test notices. A mutant is only ever applied to a copy of the tree under `build/mutants/<id>/`, never to the product.

## Table

| Column | Meaning |
|--------|---------|
| id | Row name (M01, M02 and so on), never reused |
| unit | Folder under `rtl/` |
| file, line | Where the fault is placed |
| kind | `control` or `data` |
| old, new | The line before and after the fault, without its indentation |
| test | `unit-<name>` for the testbench in `dv/unit/<name>/`, or `top-<test>` for a test of `dv/tests/cases/top.list` (`top-all` runs the whole list) |

Lines starting with `#` are notes. The first says what the table is, and each draw adds one naming its seed.

## Drawing rows

`draw.py` lists every single-line statement inside the always blocks, functions and continuous assignments of the files in each unit's `.f` list, leaving out assertions, loop headers and reset conditions. Each line gets the first operator of a fixed list that occurs in it exactly once:

| Operator | Fault |
|----------|-------|
| `==`, `!=` | swapped |
| `&&`, `\|\|` | swapped |
| ` < `, ` > `, ` >= ` | made `<=`, `>=`, `>` |
| ` + `, ` - ` | swapped |
| ` & `, ` \| ` | swapped |
| `!`, `~` in front of a name | removed |
| `1'b1`, `1'b0`, `'0`, `'1` | inverted |
| `if (` | `if (!` |
| plain move | right-hand side forced to `'0` (never for an enum target) |

A line is `control` when it is a condition or a ternary, or when its target is a one-bit signal or is named like a valid, ready, state, count, pointer or similar. Everything else is `data`. Half of the rows come from each pool. `shuf` picks them, reading its random bytes from AES-CTR keyed with the seed name, so a draw on the same tree can be repeated exactly:

```
python3 dv/mutants/draw.py --units host ctx sq tx link rx tpt place reseq rel cq --count 30 --seed qinghai-rnic-mutants-1
```

A later draw takes a new seed, skips lines already in the table and appends its rows. Rows are never edited. A row is deleted only when its line is gone or it does not build.

A unit that joins the design later gets its rows from a draw of its own, sized to its number of candidate lines at the rate of the first draw, which took 30 rows from 3,038 lines (about one row per 100 lines). qh_resp has 404 candidate lines (278 control, 126 data), so it got four rows, M36 to M39:

```
python3 dv/mutants/draw.py --units resp --count 4 --seed qinghai-rnic-mutants-3
```

M06 left the table when its line of qh_reseq appeared twice, and its place was taken by one row drawn from qh_reseq alone with seed `qinghai-rnic-mutants-4` (M40, killed by the reseq testbench).

Because two of the four qh_resp rows survive, qh_resp got four more rows, M41 to M44, drawn after the table reached 34 rows:

```
python3 dv/mutants/draw.py --units resp --count 4 --seed qinghai-rnic-mutants-5
```

M42 (`ar_len` of the atomic line read made all ones) and M44 (every atomic slot load into slot 0) are killed by the resp testbench on seed 1 and run in CI. M43 makes an expired waiter of qh_resp_intake remove the oldest waiter instead. It survived seed 1 until the testbench got a case in which a younger waiter expires while an older one, refused again since, still waits. With one entry free, a request at `epsn` from a connection outside the queue must then be refused and the older waiter must take the entry, and M43 accepts the first and refuses the second. M41 turns the backoff test of a refused response into one that never comes due. Its first seed-1 run hit the 300 s wall-clock limit on a machine loaded to 40 runnable jobs. A later run ended at the testbench's 200,000-cycle watchdog after 95 s, and the testbench now also sends one retry-later NAK and expects the resend within `BACKOFF + 32` cycles, which fails M41 at about cycle 27,000. Both rows run in CI.

Four rows that had left the table come back with their original faults from the first draw, each on the line that does the original job today. M46 (M06) inverts the read condition of the acknowledgment builder in qh_reseq_ack, and the reseq testbench finds acknowledgments that are never sent. M49 (M22) forces the waiter of a lookup that joins or allocates a miss slot of qh_ctx to all ones, and the ctx testbench sees an answer for an idle tag. M50 (M25) makes every plain write a notifying one and every notifying write plain, and `single_write` seed 1 reports unexpected notifications. M51 (M26) sends inline packets of the intake with address zero, so a send that reads its data from the send queue carries the wrong bytes, which `inline_busy` seed 124 finds. All four run in CI.

M21 does not come back. Its fault filled the candidate vector of the record pick with ones before a loop that set every bit, and that vector has had no default since. On the tree just before the default was removed, `equiv.py M21` proved the fault equivalent to the original in all 263 partitions of qh_reseq, in 26.6 minutes of wall time on two cores of a machine loaded to about 18 runnable jobs. The record pick and the acknowledgment pick were the slowest partitions, so the proof is too slow for CI.
Five qh_rel rows that had left the table came back with new ids, each with its old fault on the line that does the old line's job today. M45 is M03, the pending mark of a connection that reaches the retry limit, which now sits in the wheel visit of qh_rel_decide. M47 is M08, the test of an expired entry, which became the lowest-bit pick over the word of the visited wheel slot. M52, M53 and M54 are the rows once placed by hand on the lost-NAK resend, the insert skip of the wheel and the window growth, whose ids M31 to M33 the second draw took again. The rel testbench kills all five on seed 1, and they run in CI through the `rel` line. M45 leaves the messages of a connection that failed at the retry limit without their completions, M47 and M53 stop timer resends, M52 drops the resend of a lost NAK, and M54 grows the window one acknowledgment late, which the gathered window shows.

The second draw's M32 did not come back. It cleared the first PSN written for each new message, and that write left qh_rel in c574212, when first PSNs came to be taken from the last PSN of the slot before. The `head_first` write the row was later moved to is a different line that stood beside it, so nothing does the faulted job any more.

## Running

`make mutants` runs the rows selected by `in_ci.txt`. A line holding a unit name selects every row of that unit with the test in its row, and is added in the landing where the unit's own tests first pass. A line holding a row id and a test selects that row with that test instead, which is how rows of units without a unit testbench run against one top-level test and seed rather than `top-all`. A test `top-<name>.<seed>` is one run of `dv/tests/cases/top.list`. `run.py` also takes `--ids` or `--units` to pick rows, and `--check` only confirms that every row still applies.

For each row the runner copies `rtl`, `dv`, `syn`, `include` and the Makefile to `build/mutants/<id>/`, puts the new text on the row's line, builds the row's simulator there with the Makefile's own rule and runs the test. `--jobs` rows are built at once, each with `--build-jobs` compiler jobs (4 and 2 by default, which fills 8 cores). Every row is compiled at the same `-O0` (`--opt`), because the chosen runs are short and compile time dominates. When the recorded line no longer holds the old text, the one line of the file that does is used. If no line or more than one line holds it, the row fails as line gone and should be deleted from the table.

Before the rows, the runner builds the unmodified tree in `build/mutants/base/` in the same way, the top-level simulator with every core. Each row's named run is also run there, and a row whose run fails on the unmodified tree is reported as `no-run` rather than killed.

### Build cache

The compiler runs through ccache (`OBJCACHE=ccache`), and its store is `build/mutants/ccache`, so nothing depends on the home directory. Every copy sits at the same depth under `build/mutants` and is built with the same flags, so a C++ file that a row's fault leaves alone is found in the cache that the unmodified build filled. Two Verilator settings are needed for that, passed through `DV_EXTRA`:

- `-fno-dfg`, because the DFG pass numbers its temporaries across the whole design, so one changed line renumbers them in every C++ file.
- `--output-groups 8`, because Verilator otherwise concatenates its small C++ files into as many groups as there are compile jobs, and the groups would differ between the unmodified build and the rows.

With both, a fault that keeps every signal alive (an operator swapped, a condition inverted) changes one or two C++ files of the top-level model. A fault that makes a register constant (M19 and M27, both `'0` rows) lets Verilator delete it, which reorders the class header that every file includes, so such a row still compiles everything.

| Top-level build, 2 compile jobs | CPU time | Wall time |
|---------------------------------|----------|-----------|
| Row before, no cache (M20) | 183 s | 222 s |
| Row with cache hits (M01, M02, M04, M05, M11, M12, M15, M20) | 38 to 56 s | 133 to 209 s |
| Row that recompiles everything (M19) | 227 s | 677 s |
| Unmodified copy, 8 compile jobs | 241 s | 652 s |

CPU times include about 20 s of Verilator itself. The wall times were taken on a machine shared with other builds (load average 20 to 28 on 8 cores), while the row before ran at a load of about 8, so compare the CPU times. Compiling one C++ file per compile (`--output-groups 0`) cut a hit row to about 30 s but made a full build cost about 400 s, which is why the runner uses eight groups. `--no-cache` builds every row from scratch without the unmodified copy. A clean `make mutants` with 29 rows (the 28 of `in_ci.txt` and M31) took 3,880 s at the load above, 652 s of it for the unmodified copy.

Runs listed in `dv/tests/cases/known_fail.list` are never used, because they would kill every row. With `--order <file>` (run name, tab, seconds on the unmodified tree) the runs of a `top-all` row go shortest first and stop at the first that kills it, so the run named in the result is the shortest killing test. The first seven top-level rows in `in_ci.txt` were chosen that way. The later ones were found by trying, shortest first, the runs that reach the faulted logic, such as a lost packet for the resend path.

| Result | Meaning | Counts as |
|--------|---------|-----------|
| killed | the test printed FAIL, gave no PASS or exited non-zero (cycle watchdogs and assertions included) | passed |
| survived | the test passed | failed |
| no-build | the copy did not build | failed, the row leaves the table |
| line-gone | the old text is on no line, or on several, of the file | failed, the row leaves the table |
| timeout | wall-clock limit (300 s for a unit test, 1200 s for a top test) | failed |
| no-run | the row's run fails on the unmodified tree, or the row has no run | failed |
| waived | survived, but listed in `waivers.tsv` | passed |

A build error or a wall-clock timeout is never counted as a kill. The runner prints one line per row and then `N passed, N failed`, and exits non-zero unless every selected row was killed. Results also go to `build/mutants/results.tsv`.

## Survivors

A survivor either gets a new check in its unit's testbench or checker, or is proved equivalent to the original. `equiv.py <id> --nomatch <net>` runs eqy on the row's unit against the unmodified RTL. The `--nomatch` nets are the one the mutant changes and the conditions that guard its readers, so that each guard is compared together with what it guards rather than as a free input. `equiv.py <id> --method induct` instead flattens both copies of the unit, pairs their registers and nets by name except the `--nomatch` nets, and has Yosys prove by induction that one step keeps every pair equal. It needs no partitions but is a single long run, and it cannot prove a row that changes a reset value, because the two copies then start from different states. A waiver names the method that proved the row, or says plainly that no proof has finished. At most two survivors may be waived, each with a written reason in `waivers.tsv` (id, tab, reason). The runner refuses a longer list.

Three rows survive today. M22 is waived without a finished proof, for the reason given in `waivers.tsv`, and M37 and M39 are described below.

M31 forces `last_wr_word` of qh_sq_pending to zero, so an operation on a bitmap word that was written in the cycle before reads the stale RAM word and loses the earlier bit. Word 0 still forwards, because the forced word is its own, and `pending` seed 121 never puts two operations on its word 7 in consecutive cycles. The `pending_word` test reaches it. Its 32 connections on node 0 share bitmap word 20 and their peers on node 1 share word 40, and each posts its writes behind one doorbell, so after its first fetch a connection moves on only through the unblocks of qh_rel and promotions from the bitmap. Under M31, seed 125 leaves two connections of word 20 with their writes never completed, and the run ends at its 20,000-cycle watchdog.

M18 puts `'1` instead of `'0` into the reset value of `f_beat` in qh_sq_fetch. Every fetch clears its own entry of `f_beat` when it starts, before its first read beat can arrive, so only a read beat for a fetch that was never issued could tell the two apart. A reset in mid-traffic does not make one, because the master shim of qh_host drops the read data of transactions issued before the reset. `formal/mutants/m18.sby` proves M18 equivalent by k-induction. Its miter runs qh_sq_fetch beside a copy that `mutant_copy.py` makes from the row of this table, on shared inputs and one reset, from the same power-up state, and asserts that every output is equal. The assumptions are the rules of the environment: a read beat comes only for an issued read with beats still to come, a reset closes every open read, and a request carries 1 to 4 WQEs and comes only while a fetch is free. The step is made inductive by three invariants. Every register but `f_beat` is equal in the two copies, an entry given a fetch since reset holds the same `f_beat` in both, and an entry not given one has no read queued, issued or open. With bitwuzla the proof took 155 to 270 s of wall time and 120 to 175 s of CPU, on two cores (one for the base case, one for the step) of a machine shared with other builds. `make formal` runs it with the other proofs, and `sby -f m18.sby` in `formal/mutants` runs it alone. The runner has no result for a proved row, so M18 is not listed in `in_ci.txt`.

Two of the eight qh_resp rows survive the resp testbench and are not run in CI. M37 resets the responder's time counter `now` to all ones instead of zero. Every reader of `now` takes a difference or a wrapping comparison against a time stamped from `now` itself, and each stamp is written before it is read. An entry's `stamp` is read only by the retry timer, for a started entry with `head` set, no drain and `una` before `next`, and every event that makes that true also writes the stamp. Its `resend_due` is read only while `resend_later` is set, and the NAK that sets it writes both. A waiter's stamp is read only while the waiter is valid. So the mutant's `now` and every stamp taken from it stay exactly one below the original's, and the two behave the same at every port. Runs on seeds 1, 2 and 3 of the current testbench matched the unmodified ones count for count (97,388 cycles and 12,427 jobs on seed 1). Like M18 it changes a reset value, so the induction method of `equiv.py` cannot prove it as it stands. We tried an induction over keys that add one to the mutant's counter and stamps, with the three submodules cut into shared inputs (a Yosys check after `techmap` showed that none of them reads `stamp` or `resend_due`). Both `equiv_induct` and yosys-smtbmc with yices ran out of memory, at limits of 6 to 12 GB and within three minutes, so no proof has finished. M39 fills the job defaults with ones instead of zeros in qh_resp_jobs. The only fields left at the default are the result of a read response and `src_key` and `src_offset` of an atomic response. `qh_tx` translates and reads only for a job without operands and copies the result only for an atomic response, so it ignores them. The two versions do differ at the `tx.job` port, so M39 is not equivalent, but neither doc/interface.rst nor doc/architecture.rst says what those fields hold, so no check of specified behaviour can see it.

M36 (round-robin candidates) and M38 (the request PSN of an atomic slot) are killed by the resp testbench and run in CI. M36 stops every new packet, and the run ends at the testbench's 200,000-cycle watchdog. M38 sends placed reports with PSN zero, and the testbench finds no atomic with that PSN.
