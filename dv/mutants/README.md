# Mutants

The mutants are deliberate test bugs. Each row of `mutants.tsv` changes one line of a unit's RTL, and we check that the row's test notices. A mutant is only ever applied to a copy of the tree under `build/mutants/<id>/`, never to the product.

## Table

| Column | Meaning |
|--------|---------|
| id | Row name (M01, M02 and so on) |
| unit | Folder under `rtl/` |
| file, line | Where the fault is placed. The line number is updated when the row's text moves and also sits on other lines of the file (M45) |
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

When M06 left the table because its line of qh_reseq appeared twice, one row was drawn from qh_reseq alone in its place with seed `qinghai-rnic-mutants-4` (M40, killed by the reseq testbench). M06 has since come back as M46.

Because two of the four qh_resp rows survived, qh_resp got four more rows, M41 to M44, drawn after the table reached 34 rows:

```
python3 dv/mutants/draw.py --units resp --count 4 --seed qinghai-rnic-mutants-5
```


## Rows that left the table and came back

Thirteen rows left the table over time, eight when their line was rewritten, deleted or came to sit beside a copy of its text, and three when their ids were given to new rows, and M01 and M15 when their runs outlasted the wall-clock limit. One fault (the second M32) was also moved to another line before its row left. Every row that left has been looked at again. Where a line of today's RTL does the job of the row's original line, the row comes back under a new id with its original fault on that line, and a comment in `mutants.tsv` names the row it restores, the commit its fault was taken from and why the line is the successor. No present row was removed.

| Left | Fault | Why it left | Survived then? | Now |
|------|-------|-------------|----------------|-----|
| M03 | pending mark at the retry limit of qh_rel cleared | its recorded line had moved, and it was taken as line gone | no result recorded; killed on seeds 2 and 3 of its own tree | M45, killed by the rel testbench |
| M06 | read condition of the acknowledgment builder of qh_reseq inverted | its text came to sit on two lines | no, it ran in CI and was killed | M46, killed by the reseq testbench |
| M46 | read condition of the builder load of qh_reseq_ack inverted | its text came to sit on three lines | no, it ran in CI and was killed before | not back |
| M01 | error flag of a filled qh_sq entry set instead of cleared | its run (`single_write` seed 2) ran past the 1,200 s wall-clock limit with an empty log in the CI run of the tree with the work-item give-back, so the cycle watchdog did not end it in time. Not traced | no, it was killed on earlier trees | not back |
| M15 | reset value of the ring write pointer of qh_sq_lists set to all ones | its run (`random_stream` seed 12) ran past the wall-clock limit after a 498 s build in the same CI run. Not traced | no, it was killed on earlier trees | not back |
| M08 | expiry test of qh_rel inverted | the scan over expiry flags became the timer wheel | no, killed on its own tree | M47, on the wheel's due-bit pick, killed by the rel testbench |
| M21 | default of the record-pick candidates of qh_reseq filled with ones | the default was deleted as redundant in the change that put the reseq rows in CI | no result recorded | not back, see below |
| M22 | default of the waiter pick of qh_ctx filled with ones | the waiter code was rewritten | yes, waived without a finished proof | M49, the waiter forced to all ones, killed by the ctx testbench |
| M25 | notify flag of a qh_tx packet taken from the wrong opcode test | the qh_tx intake was rewritten | not tried | M50, killed by `single_write` seed 1 |
| M26 | inline address of a qh_tx packet forced to zero | the qh_tx intake was rewritten | not tried | M51, killed by `inline_busy` seed 124 |
| first M31 | lost-NAK resend test of qh_rel inverted, placed by hand | its id was given again by the second draw | never recorded; killed on its own tree | M52, killed by the rel testbench |
| first M32 | insert skip of the qh_rel wheel, `&&` made `\|\|`, placed by hand | as above | never recorded; killed on its own tree | M53, killed by the rel testbench |
| first M33 | window growth test of qh_rel, `>=` made `>`, placed by hand | as above | never recorded; killed on its own tree | M54, killed by the rel testbench |
| second M32 | first PSN written for a new message of qh_rel forced to zero | the write was removed, after the row had been moved onto the `head_first` write beside it | no, killed in both forms | not back, see below |

The "Survived then?" column comes from the table's history and the README of the time, and where nothing was recorded, from a rerun of the old fault on its own tree with that tree's unit testbench. Two rows cannot come back. M21's default was overwritten by a loop that set every bit of the vector, and the vector has had no default since. On the tree just before the line was deleted, `equiv.py M21` proved the fault equivalent in all 263 partitions of qh_reseq, which took 26.6 minutes on two cores, so that proof is not rerun in CI. The second M32 faulted the first-PSN RAM write of qh_rel, which went when first PSNs came to be taken from the last PSN of the slot before. The `head_first` write it was moved onto in the qh_rel split was a different line beside it, so that move rewrote the fault. Nothing does the original job today.

Other changes to rows since they were drawn. M11, M13, M33 and M40 kept their text but followed it into the files their units were split into (M40 twice, the second time into qh_reseq_owed), and M45 and M46 follow their lines of qh_rel_decide and qh_reseq_ack by number, because their text sits on several lines. M01 and M19 followed their lines into qh_sq_entries and qh_sq_slots when qh_sq was split, and M01 now names the port `fill_idx` where it named `fill.fill_idx`. M40 and M41 to M44 were drawn because rows of their units had left or survived, and they stay in the table with the rows they were drawn beside. M11 runs against `pending` seed 121, because `shared_set` seed 41 no longer kills it once doorbells may hold only 11 of the 16 lookup tags.

## Running

`make mutants` runs every row of the table. A row of a unit with its own testbench runs that testbench on seed 1. A row of a unit without one (qh_sq, qh_tx, qh_rx, qh_place) runs the one test named for it in `runs.txt`, a top-level run or a testbench of one module of the unit (M31 runs `unit-sq_pending`), the shortest found that kills it, and a row whose table test is still `top-all` with no named run fails as `no-run`. A test `top-<name>.<seed>` is one run of `dv/tests/cases/top.list`. Plusargs after the test in `runs.txt` go on the row's run and on the run of the unmodified design it is compared with. M01 and M15 stop every completion, and `+stall_limit=20000` lets the testbench's own progress watchdog fail them after 20,000 quiet cycles rather than the default 200,000, which took over 500 s each at `-O0`. `run.py` also takes `--ids` or `--units` to pick rows, `--all-runs` to let a `top-all` row try the whole list when its killing run is being looked for, and `--check` only confirms that every row still applies.

### Shared builds

All rows that run on one simulator are built into one copy of the tree, `build/mutants/sim-<name>/` (`sim-top` for the top-level rows, `sim-resp` for the resp testbench and so on). On its line each row becomes a choice between its new and its old expression,

```
now <= (qh_mutant_pkg::active == 32'd37) ? ('1) : ('0);
```

and `qh_mutant_pkg.sv`, compiled only into these copies, sets `active` once from `+mutant=<number>` before time zero. A run with `+mutant=37` is then the design with M37 and nothing else, and a run without the plusarg is the unmodified design. The switched expression is the right-hand side of an assignment or the condition of an `if`, so old and new keep the width their context gives them. `--check` says for every row whether it fits. A row that does not fit, and every row with `--separate`, gets a copy of its own under `build/mutants/<id>/` with the plain fault, and its kills are checked against an unmodified copy in `build/mutants/base/`. If a shared copy does not build, its rows fall back to copies of their own.

Every run of a shared copy is compared with the same run without a row: a row counts as killed only if that run passes on the same simulator. This replaces the separate build of the unmodified tree. The top-level copy is built with `--jobs` compile jobs (every core by default) and the unit copies beside it with `--build-jobs` (2). Runs start as soon as their copy is built, `--jobs` at once, longest first by `dv/tests/cases/times.list`. Everything but the top-level build and its runs runs at `nice` 10, so the top-level copy, which is the longest chain, keeps its cores. Proofs of `proofs.tsv` start at once and are used only if their row survives. Builds are compiled at `-O0` (`--opt`), because compile time dominates the short runs, and `--build-wrapper` puts a command such as a lock in front of every build.

When the recorded line no longer holds the old text, the one line of the file that does is used. If no line or more than one line holds it, the row fails as line gone, and its line number must be brought up to date.

A row that survives its test and is listed in `proofs.tsv` then needs its command there to prove it equivalent to the original without a bound. A row that survives and is listed in `waivers.tsv` is waived, and at most two rows may be listed there. Every other survivor fails `make mutants`. One listed in `known_survivors.tsv` is printed as `known`, so that the README's known-issues list can point at it, but it fails the run all the same. That list is empty today.

## Build cache

The compiler runs through ccache (`OBJCACHE=ccache`). Its store is the one `CCACHE_DIR` names (CI sets `build/ccache` for all its builds), or `build/mutants/ccache` when none is set, so nothing depends on the home directory. Every copy sits at the same depth under `build/mutants` and is built with the same flags, so a C++ file that a row's fault leaves alone is found in the cache that the unmodified build filled. Two Verilator settings are needed for that, passed through `DV_EXTRA`:

- `-fno-dfg`, because the DFG pass numbers its temporaries across the whole design, so one changed line renumbers them in every C++ file.
- `--output-groups 8`, because Verilator otherwise concatenates its small C++ files into as many groups as there are compile jobs, and the groups would differ between the unmodified build and the rows.

With both, a fault that keeps every signal alive (an operator swapped, a condition inverted) changes one or two C++ files of the top-level model. A fault that makes a register constant (M19 and M27, both `'0` rows) lets Verilator delete it, which reorders the class header that every file includes, so such a row still compiles everything.

| Top-level build, 2 compile jobs | CPU time | Wall time |
|---------------------------------|----------|-----------|
| Row before, no cache (M20) | 183 s | 222 s |
| Row with cache hits (M01, M02, M04, M05, M11, M12, M15, M20) | 38 to 56 s | 133 to 209 s |
| Row that recompiles everything (M19) | 227 s | 677 s |
| Unmodified copy, 8 compile jobs | 241 s | 652 s |

CPU times include about 20 s of Verilator itself. The wall times were taken on a machine shared with other builds (load average 20 to 28 on 8 cores), while the row before ran at a load of about 8, so compare the CPU times. Compiling one C++ file per compile (`--output-groups 0`) cut a hit row to about 30 s but made a full build cost about 400 s, which is why the runner uses eight groups. `--no-cache` builds every row from scratch without the unmodified copy. A clean `make mutants` with 29 rows took 3,880 s at the load above, 652 s of it for the unmodified copy.

Runs listed in `dv/tests/cases/known_fail.list` are never used, because they would kill every row. With `--order <file>` (run name, tab, seconds on the unmodified tree) the runs of a `top-all` row go shortest first and stop at the first that kills it, so the run named in the result is the shortest killing test. The first seven top-level rows of `runs.txt` were chosen that way. The later ones were found by trying, shortest first, the runs that reach the faulted logic, such as a lost packet for the resend path.

| Result | Meaning | Counts as |
|--------|---------|-----------|
| killed | the test printed FAIL, gave no PASS or exited non-zero (cycle watchdogs and assertions included) | passed |
| proved | survived its test, and its command in `proofs.tsv` proved it equivalent | passed |
| waived | survived, and is listed in `waivers.tsv` | passed |
| known | survived, and is listed in `known_survivors.tsv` | failed, printed apart |
| survived | the test passed | failed |
| not-proved | survived, and its proof failed or was left undecided | failed |
| no-build | the copy did not build | failed |
| line-gone | the old text is on no line, or on several, of the file | failed |
| timeout | wall-clock limit (300 s for a unit test, 1,200 s for a top test, 900 s for a proof) | failed |
| no-run | the row's run fails on the unmodified tree, or the row has no run | failed |

A build error or a wall-clock timeout is never counted as a kill. The runner prints one line per row and then the number of rows killed, proved, waived, known and failed, and exits non-zero if any row failed. Results also go to `build/mutants/results.tsv`.

## Survivors

A survivor either gets a new test or a new check in its unit's checker, or is proved equivalent to the original by a tool. `equiv.py <id> --nomatch <net>` runs eqy on the row's unit against the unmodified RTL. The `--nomatch` nets are the one the mutant changes and the conditions that guard its readers, so that each guard is compared together with what it guards rather than as a free input. `equiv.py <id> --method induct` instead flattens both copies of the unit, pairs their registers and nets by name except the `--nomatch` nets, and has Yosys prove by induction that one step keeps every pair equal. It cannot prove a row that changes a reset value, because the two copies then start from different states. For such a row, a SymbiYosys miter with invariants of its own is written under `formal/mutants/`, and `formal/mutants/mutant_copy.py` makes its mutant copy from the row of this table.

Every row of the table is killed today except three. M18 and M37 are proved, M39 is waived, and no row is a known survivor.

M18 puts `'1` instead of `'0` into the reset value of `f_beat` in qh_sq_fetch. Every fetch clears its own entry of `f_beat` when it starts, before its first read beat can arrive, so only a read beat for a fetch that was never issued could tell the two apart. A reset in mid-traffic does not make one, because the master shim of qh_host drops the read data of transactions issued before the reset. `formal/mutants/m18.sby` proves M18 equivalent by k-induction. Its miter runs qh_sq_fetch beside the mutant copy, on shared inputs and one reset, from the same power-up state, and asserts that every output is equal. The assumptions are the rules of the environment: a read beat comes only for an issued read with beats still to come, a reset closes every open read, and a request carries 1 to 4 WQEs and comes only while a fetch is free. The step is made inductive by three invariants. Every register but `f_beat` is equal in the two copies, an entry given a fetch since reset holds the same `f_beat` in both, and an entry not given one has no read queued, issued or open. With the beat assumption removed the miter fails at step 2, and a cover run reaches a fetched WQE leaving at step 6. With bitwuzla the proof took 155 to 270 s of wall time on two cores of a machine shared with other builds.

M37 resets the time counter `now` of qh_resp to all ones instead of zero. Every reader of `now` compares it with a stamp taken from `now` itself, by a wrapping difference (`now - stamp`, `psn_lt`), and each stamp is written before it is read: an entry's stamp whenever its head is set, `resend_due` together with `resend_later`, and a waiter stamp together with its valid bit. The mutant therefore runs exactly one count behind the original at every stamp that is read. Seeds 1 to 3 of the resp testbench match the unmodified run count for count (97,388 cycles and 12,427 jobs on seed 1).

`formal/mutants/m37.sby` proves this by k-induction of depth 2, at the sizes of `formal/resp` (4 entries, 4 waiters, 2 atomic slots, 16 context entries). The miter `qh_resp_m37_miter.sv` runs qh_resp beside the mutant copy on shared inputs and one reset, from the same power-up state, with no other assumption, and asserts that every output is equal. A plain induction cannot prove the row, because two states whose counters and stamps differ by the same amount give equal outputs forever. The step is made inductive by pairing the registers: the mutant's `now` is one behind, an entry's `stamp` is one behind while its head is set and `resend_due` while `resend_later` is set, a waiter's stamp is one behind while the waiter is valid, and every other register and memory word, including the other fields of each entry, is equal. `formal/mutants/state_list.py` writes that last list (159 terms) from the netlist of the miter each time the proof runs, so a register added to qh_resp is compared without an edit. The proof took 75 s of wall time and 464 MB at its peak. With the timer resend in the mutant copy changed to take its stamp from `now + 1`, the induction step fails on the stamp pairing and the proof does not pass. At the full 32 entries the proof was not run. The invariants are per entry and per waiter, so the sizes should not matter, but that is an argument, not a result.

The earlier attempts at full size ran out of memory: a Yosys induction with the job, start and atomic blocks cut off at 12 GB, and yosys-smtbmc with yices at 8 GB.

M39 fills the job defaults of qh_resp_jobs with ones instead of zeros. The only fields left at the default are the result of a read-response job and `src_key` and `src_offset` of an atomic-response job, which qh_tx does not read for those kinds, and which neither the specification nor the microarchitecture defines. The two versions differ at the `tx.job` port, so M39 is not equivalent, but nothing specified can see it, and it is the only waiver.

The other survivors of earlier landings are killed now:

- M31 forces `last_wr_word` of qh_sq_pending to zero. The bitmap RAM is written a cycle after the read-modify-write, so an update reads a word that misses the write of its own cycle and of the cycle before, and those two come from the write register and `last_wr_word`. Under M31 the second forwarding only matches word 0, so an update of another word two cycles after the previous update of that word, with exactly one other update between, reads the stale RAM word. The top-level runs `pending_word` seed 125 and `pending` seed 121 stopped making that pattern, so the unit testbench `sq_pending` drives it directly. Every phase starts with eight such spaced pairs, given as unblocks so that each reaches the read-modify-write in the cycle it is given, and then sets, unblocks and takes run at random on one to four words. A reference set of pending connections checks every take, and each phase ends with a drain that must give back every connection. On seed 1 M31 takes a connection that was never pending in cycle 13, and the unmodified tree passes seeds 1 to 6.
- M41 turns the backoff test of a refused response into one that never comes due. The resp testbench case `retry_later_resend` sends one retry-later NAK and expects the resend within `BACKOFF` + 32 cycles of it.
- M43 makes an expired waiter of qh_resp_intake remove the oldest waiter instead. The case `waiter_order` fills every entry, lets a younger waiter expire while an older one, refused again, still waits, and checks which connections are then refused and accepted.

M36 (round-robin candidates) stops every new packet, and the resp testbench ends at its 200,000-cycle watchdog. M38 (the request PSN of an atomic slot) sends placed reports with PSN zero, and the testbench finds no atomic with that PSN. M42 (`ar_len` of the atomic line read made all ones) and M44 (every atomic slot load into slot 0) are killed by the resp testbench on seed 1.
