# Rubellite-PSM

Version 1.0

Rubellite-PSM is the power-saving controller of a 50G-class PON ONU, written
in SystemVerilog. It decides when the optics and SerDes may doze or sleep,
sequences their power domains, keeps downstream frame time on a 32.768 kHz
sleep clock while the receiver is off, and turns the transmitter on ahead of
every upstream burst it can reach. The main clock runs at 622.08 MHz.

The repository also holds Rubellite-DBA, the bandwidth allocation engine of
the OLT, a block of its own described in its section below.

```
              OLT events     PLOAM requests      grants       misses
                  |               ^                 |            ^
                  v               |                 v            |
   APB ---> +-----------+   +-------------+   +-----------------------+
   irq <--- | registers |   | negotiation |   | grant look-ahead and  |
            +-----------+   +-------------+   | transmit scheduler    |
                  | config        | allow,    +-----------------------+
                  v               v ack,fail    | demand, burst, forced
   UNI  --> +-------------+   +---------------------+   +--------------+
   occupancy| wake detect |-->| power-state engine  |-->|    power     |--> o_pwr_req
            +-------------+   +---------------------+   |  sequencer   |<-- i_pwr_ack
                                 ^ timed wake,  | arm   +--------------+
                                 | fault, lock  v
   framer --> +-----------+   +-------------------------------------+
   sync, SFC  | estimator |<->| sleep timebase: main side  |  core  |<-- 32.768 kHz
              +-----------+   | local time, frame timer    | (sleep |
                              | watchdog, crossings        | clock) |
                              +-------------------------------------+
```

## Features

- Doze, cyclic sleep and watchful sleep, ten engine states, every transition
  in one cycle, forced over remote over local wake ranking.
- Wake decision within 6 cycles of any wake cause to the first power request.
- Four to eight power domains raised and lowered in dependency order, with
  acknowledgment timeouts, reversal mid-sequence and a hard transmitter gate
  on receiver sync.
- Sleep timebase on the always-on clock with a fractional frame-phase
  accumulator, early wake covering lock times and drift, snapshots, and an
  oscillator watchdog. All crossings are Gray or handshake synchronizers.
- Drift estimator: PI loop on sleep-tick stamps with serial multiplies,
  outlier rejection, a lock flag and a wake correction on the frame grid.
- Grant look-ahead of 8 to 32 records with warm-up lead, doze gap gating and a
  miss report for every grant it cannot reach.
- Wake on traffic with per-class thresholds and an urgent class.
- APB4 register block with interrupt and saturating event counters, and the
  C header `sw/rbl_psm_regs.h`.

The design is specified in `doc/specification.rst`, its ports and registers in
`doc/interface.rst`, the tests in `doc/test_plan.rst` and the review findings
in `doc/design_review.rst`.

## Builds

| Build   | Grant depth | Classes | Domains | Fraction bits | File list                |
|---------|-------------|---------|---------|---------------|--------------------------|
| minimum | 8           | 4       | 4       | 24            | `rtl/rbl_psm_min.f`      |
| default | 16          | 8       | 6       | 32            | `rtl/rbl_psm_default.f`  |
| maximum | 32          | 16      | 8       | 32            | `rtl/rbl_psm_max.f`      |

The tests also use a build named `wrap`, the default build whose local time
starts 2^23 cycles before its 2^32 wrap (parameter `LOCAL_TIME_START`, 0 in
every shipped build). It exists only in the test runner and is not shipped.

## Running

```
make lint     # Verilator -Wall and slang on the three builds of each block
make elab     # synthesis design check: no latch, loop, undriven or multiply driven net
make test     # register header checks, unit and top-level tests of both blocks
make coverage # line, branch and cover-point coverage of rtl/ over the whole list
make synth    # synthesis of the default build at the ASAP7 slow corner
make synth-dba # synthesis of the allocation engine's default build
make pnr      # release: synthesis, layout at both corners and the sign-off table
make equiv    # release: routed netlist against the RTL
make gatesim  # release: reset check and ctl_doze_cycle on both netlists
```

`make pnr`, `make equiv` and `make gatesim` run outside CI, in that order,
because the last two read the netlists of `make pnr`. `make synth` and
`make synth-dba` fail when synthesis fails or when the slack at 622.08 MHz by
the synthesis tool's layout estimate is negative.

`make test` is the test command. `make test SIM=verilator` runs the same
suite in Verilator, and `ONLY=<regex>` selects runs. `make test` also runs a
share of the list (`dv/tests/cases/random_init.list`) in Verilator with every
register starting from a random value drawn from the run's seed. The team's tools and
their versions are described in `tools/README.rst`.

## Measured results

Each figure below was printed by the make target named with it, on the current
main, in the team simulator and on the default build unless the table says
otherwise.

| Target (requirement) | Measured | Make target, test |
|---|---|---|
| Wake decision in 6 cycles or fewer | 4 cycles worst (traffic, urgent class, sleep-allow off, mode withdrawn, operational state lost), 3 (forced wake, software wake, power saving disabled) | `make test`, `ctl_wake_doze` (three builds) |
| The same for the stopped oscillator, from the watchdog threshold | 3 cycles in asleep, listen, watch-off and during an arm transfer, in all three builds | `make test`, `sleep_osc_stop_wake` (three builds), `ctl_wake_sleep` |
| The same for the other causes in the receiver-off states | 3 (forced), 4 (traffic), 5 (timed wake and sleep-domain reset, from the oscillator edge) | `make test`, `ctl_wake_sleep` |
| Every grant with lead at least the warm-up has the transmitter on by its start | 0 reachable grants not served, over 1,262 checked in random trains with backpressure (three builds, three seeds each); 0 in trains across the local-time wrap and in the directed grant tests | `make test`, `grant_train`, `grant_time_wrap` |
| Estimator within 2 ppm of the true ratio 64 frames after a 50 ppm step | +0.411 ppm and −0.012 ppm (unit; −0.215 ppm in the minimum build); acquisition from ±150 ppm +0.595 ppm and −0.640 ppm (unit) | `make test`, `unit_estimator_step_up`, `unit_estimator_step_down`, `unit_estimator_acquire_pos`, `unit_estimator_acquire_neg` |
| Frame phase at wake within 1 µs (622 cycles), 200 ms sleeps, ±150 ppm, 1 ppm/s wander | 262.6 cycles (0.422 µs) worst over 52 sleeps from −150 to +150 ppm with ±1 ppm/s wander and a ±2 ppm ratio error | `make test`, `unit_timebase_core_sweep_200ms` |
| The same at the top level, 200 ms sleeps at the extreme offsets | −9.7 cycles (+150 ppm) and −0.6 cycles (−150 ppm) | `make test`, `sleep_200ms_pos150`, `sleep_200ms_neg150` |
| The same with 1 ppm/s of wander, one sleep in each direction | −22.7 cycles (+150 ppm) and +13.4 cycles (−150 ppm) | `make test`, `sleep_200ms_pos150_wander`, `sleep_200ms_neg150_wander` |
| The same in watchful sleep, eight 200 ms intervals with wander | 88.5 cycles worst over the eight wakes | `make test`, `sleep_watchful_wander` |
| The same for the first 200 ms sleep after a reset | −16.2 (+150 ppm), −11.2 (−150 ppm), +19.2 (+20 ppm), −16.0 (−20 ppm), −22.3 cycles (+3 ppm) | `make test`, `sleep_after_reset_pos150`, `_neg150`, `_pos20`, `_neg20`, `_pos3` |
| The same across the local-time wrap | −1.0 cycles at the wake of a cyclic sleep whose receiver-off interval spans the wrap | `make test`, `sleep_time_wrap` (wrap build) |
| Line and branch coverage of the RTL, 90 % each | 98.7 % of lines (804 of 815) and 97.9 % of branches (611 of 624), over every run of the list in the three builds, the wrap build and the unit benches; the lowest file is the timebase core at 92.9 % of its branches | `make coverage` |
| Cover points of the test plan | 53 of 53 hit | `make coverage` |
| Synthesis of the default build at 622.08 MHz, ASAP7 slow corner | 33,047 cells, 7,704 registers, area 4,350.9 µm²; met with 161.3 ps to spare by the synthesis tool's layout estimate, −5.8 ps worst and −7.1 ps total negative slack before repair | `make synth` |
| Layout of the default build, ASAP7, slow (WC) and fast (BC) corners | main clock setup 249.0 ps (WC) and 536.8 ps (BC), hold 53.8 ps (WC) and 3.8 ps (BC); sleep clock met at both; total negative slack 0; no endpoint within a tenth of the period; 0 unrouted nets, 0 router DRC violations; 44,487 cells, 5,750.0 µm² | `make pnr` |
| Routed netlist equal to the RTL | equivalent | `make equiv` |
| Mutants: 30 one-line faults in copies of the RTL (deliberate test bugs) | 26 killed, 3 proved equivalent by eqy (d1m11, d1m20, d1m21), 1 waived with its reason (d1m26, visible only to a master that breaks the APB protocol); every proof reruns in each run | `make mutants` |
| Netlists from an unknown state | every control output known after reset over 160,000 cycles, and `ctl_doze_cycle` passes, on the synthesized and the routed netlist | `make gatesim` |

The top-level sleep tests run the middle of each long receiver-off interval on
a main clock slowed 256 times, from 8 sleep ticks after the entry to 24 before
the timed wake, to keep the suite short. The design keeps no time on main
cycles across the interval. Tests whose checks need the main clock at its true
error all through an interval (`sleep_main_error`, `pair_snapshot_crossing`,
the wrap tests) keep it, and the test plan lists which do which.

## Release 1.0

This is release 1.0 of Rubellite-PSM. Every feature listed above is in the RTL
and tested at the top level in all three builds, the four targets of the
requirements are measured by `make test` with the figures above, and no hang or
data corruption is known.

For the release, CI ran on a clean clone (lint, design check, `make test`,
`make coverage`, proofs and mutants, which passed in 51 minutes on eight cores; the
known issues give the CI time of the current suite), and `make synth`,
`make pnr`, `make equiv` and `make gatesim` were run on the released RTL and
pass. Not run: a DRC or LVS sign-off beyond the router's own check, timing at
more than one RC corner, gate-level runs with delays, the layout of the minimum
and maximum builds, and gate-level tests other than `ctl_doze_cycle`.

## Known issues

Each item names what fails or is missing and why. Runs that fail stand in
`dv/tests/cases/known_issues.list`, so `make test` and `make coverage` report
them without failing.

| Item | Status |
|---|---|
| Late miss reports | A few miss reports land a cycle or more after the record's start (a start already past, a lead of 1, a start equal to that of a preceding record of size 0, an acceptance miss displaced by misses at consecutive starts), as the specification's Grant scheduler section states. |
| Snapshot crossing at a 30 % slow main clock | `pair_snapshot_crossing` fails against the reference model in its 30 % slow round. The first frame sync after the wake comes 37,649 main cycles (0.69 of a frame in true time) after the last predicted frame start, the design strobes on it, and the model, which counts the half frame in main cycles, does not. The specification gives the relock rule only for a main clock within 100 ppm, so neither side is shown wrong. |
| Ratio with only short receiver-off intervals | The wake correction is made only over 32 ticks or more. Where every receiver-off interval is shorter and ends at its first in-sync strobe, with no ordinary update between, the ratio is never updated, so under 1 ppm/s of wander it drifts until an ordinary update or a longer interval comes. Found by reasoning; no test reaches it. |
| CI time | The aim is at most 30 minutes on eight cores and at most 75 held to two, with the controller's part at most two thirds of each. `.ci/run` on clean clones with an empty HOME passed in 19 minutes 35 seconds on eight cores (lint 6 s, design check under 1 s, `make test` 509 s, `make coverage` 451 s, proofs 34 s, mutants 170 s with every equivalence proof rerun) and in 58 minutes 29 seconds held to two (lint 6 s, `make test` 1,487 s, `make coverage` 1,640 s, proofs 68 s, mutants 303 s), about 127 and 114 CPU-minutes. The totals meet both aims. The controller's part was not timed apart from the allocation engine's, so that aim is not shown. Most of the time is the team simulator's `make test` and the open simulator's coverage list, both dominated by the long sleep runs. |

## Rubellite-DBA

Rubellite-DBA is the dynamic bandwidth allocation engine of a 50G-class PON
OLT, one PON port per instance, and the first companion block of this
repository. It is usable alone and shares no logic with the power-saving
controller. At every downstream frame start it builds the bandwidth map, the
list of upstream allocations that the OLT's framer sends in the next frame
header, from the service contract of every allocation, the ONUs' queue reports
and the power state of every ONU. It runs on one 622.08 MHz clock.

```
  APB ---> +-----------+ table commands  +-------------------------------+
  irq <--- | registers |---------------->| tables: config, state, report,|
           +-----------+                 | snapshot (one-port RAMs, two  |
                 | config, counters      | slots a cycle)                |
                 v                       +-------------------------------+
  frame  --> +---------+ start, passes     ^ slot A reads   ^ slot B writes
  start      |  frame  |-----------+       |                |
             +---------+           v       |                |
  reports -> +---------+ drain  +-------------+  +--------------------+
             | report  |------->|   pass 1,   |->|  layout: cursor,   |--> map
             |  FIFO   |        |   surplus   |  |  records, G, snap- |    buffers
             +---------+        | (divider)   |  |  shots, directed   |     |
  ONU    --> +---------+        +-------------+  +--------------------+     v
  events     |   ONU   |-------------^-----------------^        +-----------------+
             +---------+                      directed -->      | map output: two |--> map beats
                                              requests          | buffers, header |<-- ready
                                                                +-----------------+
```

### Features

- The whole map of every frame from fixed, assured and surplus contracts:
  fixed words every service interval, assured words up to demand and credit,
  and five surplus classes in strict priority, each divided by weight through
  a serial divider in share rounds that go on while a round caps an entry (up
  to four rounds after a third in a build), so that what an entry cannot take
  goes to the others by weight, with a carried remainder and a fill pass. A
  class's first round keeps back the burst cost and one word of every entry
  it has still to visit and starts one entry further on each map, so every
  eligible entry gets surplus in a map whose capacity for the class covers
  that. Near the record limit an entry refused a record leaves the class's
  later rounds, and the next map short of records starts with the entries
  refused, so the records go round the class.
- Demand accounting on 24-bit grant counters with per-map snapshots, a report
  window of 2 to 7 maps, stale-report checks and a report FIFO of
  `2 * MAP_RECORDS + 64` that takes one report a cycle.
- ONU power states: low-power ONUs get only DBRu-only, PLOAMu and forced-wake
  records, and PLOAMu words and FWI are placed on the ONU's burst.
- An 8-entry queue of directed requests (quiet windows and directed
  allocations) placed ahead of the table's records.
- Every record held to its 14-bit size, capacity and burst overhead charged
  at the grant, `MAP_RECORDS` records a map, and a map never past
  `FRAME_WORDS`.
- Two map buffers and a header beat per map, so a slow framer skips a map
  rather than delaying one.
- APB4 registers with indirect table access, an interrupt and ten saturating
  event counters, and the C header `sw/rbl_dba_regs.h`.

The design is specified in `doc/dba_specification.rst`, its ports and
registers in `doc/dba_interface.rst`, the tests in `doc/dba_test_plan.rst` and
the review findings in `doc/dba_design_review.rst`.

### Builds

| Build   | Allocations | ONUs | Records a map | File list               |
|---------|-------------|------|---------------|-------------------------|
| minimum | 64          | 16   | 64            | `rtl/rbl_dba_min.f`     |
| default | 256         | 64   | 256           | `rtl/rbl_dba_default.f` |
| maximum | 1,024       | 256  | 512           | `rtl/rbl_dba_max.f`     |

The tests also use a build named `gwrap`, the default build whose grant
counters start 4,096 words below their wrap (parameter `G_START`, 0 in every
shipped build). Arrays over 4,096 bits sit in the kit's memory macros behind
the RAM wrappers, with simulation models of our own in `rtl/macros/`.

`make lint`, `make elab`, `make test`, `make formal` and `make mutants` cover
both blocks, and `make synth-dba` synthesizes this one. `make coverage`,
`make pnr`, `make equiv` and `make gatesim` cover the power-saving controller
only.

### Measured results

Each figure was printed by the make target named with it, on the current main,
in the team simulator unless the table says otherwise.

| Target | Measured | Make target, test |
|---|---|---|
| Every map holds exactly the reference model's beats | every beat of every map checked in 139 runs of the three builds (and the `gwrap` build), and in 12 runs from random register values in the open simulator, four in each build | `make test`, every `dba_*` test |
| Fixed words every service interval, assured words up to demand | met in every map of every run | `make test`, `dba_fixed_assured`, `dba_soak` |
| Granted payload never above reported demand plus fixed words | 0 words over, in all three builds | `make test`, `dba_over_grant` |
| Surplus shares within 5 % of weight over 256 maps | worst 0.40 % (minimum), 0.52 % (default), 0.59 % (maximum) under saturation; 0.02 % in every build for a class whose two heaviest shares pass the 14-bit record size, 0.00 % in every build for a class whose first three records fill one after the other, 0.22 % in every build for twelve weight-1 entries with 1.75 words each beyond their burst overheads, and 0.16 % (minimum), 0.25 % (default) and 0.78 % (maximum) near the record limit, with 56 of 64, 248 of 256 and 504 of 640 saturated entries of weights 1 and 40 given a record in each map and every entry a record in 224, 248 and 201 or 202 of the 256 maps | `make test`, `dba_surplus_saturation`, `dba_surplus_capped`, `dba_surplus_chain`, `dba_surplus_reserve`, `dba_surplus_record_limit` |
| No idle word while an eligible entry has demand and credit (within the conditions of the specification's Targets) | 0 unexplained idle words, 0 maps without surplus for an eligible entry, in all three builds; at a capacity of one word and one burst cost an entry, every entry had a record of at least one word in each of 256 maps with no idle word, for twelve weight-1 entries and for ten entries of two classes on four profiles with a shared ONU and PLOAMu pending | `make test`, `dba_surplus_saturation`, `dba_surplus_reserve` |
| Build time within `24 * NUM_ALLOC + 512` cycles | worst 582 of 2,050 (minimum), 1,605 of 6,658 (default), 5,204 of 25,090 (maximum) in `dba_soak`, 630 of 2,048 and 5,138 of 25,088 in `dba_over_grant`, each bound with two cycles added for the one report still waiting at a frame start where one was, as the specification allows, and 876 of 2,048, 3,180 of 6,656 and 8,556 of 25,088 near the record limit | `make test`, `dba_soak`, `dba_over_grant`, `dba_surplus_record_limit` |
| Report intake at one per cycle | ready never low at line rate across frame starts, no report lost, in all three builds | `make test`, `dba_reports_line_rate` |
| A report is used up once granted (review D5) | nothing granted from a used-up report over 1,080 maps, also across the grant counter's wrap | `make test`, `dba_silent_onu` |
| Proofs: map within the frame and in start order, no write to the buffer being read, report FIFO loses and duplicates nothing, directed requests leave in order once | all four pass, three by 3-step induction and one by `abc pdr` induction, at 4 entries, 2 ONUs and 4 records | `make formal` |
| Mutants: 30 one-line faults in copies of the RTL (deliberate test bugs) | 29 killed, 1 proved equivalent from reset by eqy (a1m20) | `make mutants` |
| Synthesis of the default build at 622.08 MHz, ASAP7 slow corner | 40,765 cells, 11,315 registers, 15,306.9 µm² (9,545.6 in macros: 14 fakeram7_128x64, 1 fakeram7_2048x39, 5 fakeregfile_128x64); met with 189.1 ps to spare by the synthesis tool's layout estimate, on the path from the pass unit's registered config word to its weight-times-share product, and with 21.9 ps worst and 0.0 ps total before repair, from the report port's sequence number to the report FIFO's RAM | `make synth-dba` |

The testbench issues frame starts every `24 * NUM_ALLOC + 1,024` cycles, or as
soon as a map has been read in the long tests, instead of every 77,760, to
keep the runs short.

### Known issues

| Item | Status |
|---|---|
| Longest build not measured at the top level | The longest passes come with the build's four rounds after a third over a long list and a fill pass. The pass unit's bench measures pass 1 and the surplus at 1,081 (minimum), 4,538 (default) and 11,179 (maximum) cycles in `unit_pass_budget`, within its limit of `22 * NUM_ALLOC + 256`, which leaves `2 * NUM_ALLOC + 256` cycles of the bound for the directed step, the layout walk and publication. No top-level test reaches that case. The longest top-level builds measured are those of `dba_surplus_record_limit` (Build time row). |
| Surplus share with many capped entries | A build runs at most four share rounds after a third, in all classes together. When only the record size caps shares in a build, as under saturation, at most four records of a map fill and the four rounds are always enough. A build in which demand or credit caps entries in more than four rounds after a third leaves what the last of them could not take to the fill pass, which gives it to the listed entries in list order, so such a class could cross 5 %. This follows from the specification's rules. No test reaches it. |
| Proportion near the record limit (review D30) | A refused entry gets nothing in that map and carries nothing into later maps, so near the record limit the surplus proportion target holds only while the weight of the entries refused is about the same in every map, as in the weights of `dba_surplus_record_limit`. With unequal weights and many entries refused it can miss by far, and the design review's independent model gives cases in the minimum build. Handing out records by weight would need a record credit per entry. No test runs such a case. |
| Pass 1 has no rotation (review D32) | Pass 1 visits the table from entry 0 in every map, so when directed and pass-1 records use up the record limit, the same last entries go without a record, a DBRu or their ONU's FWI and PLOAMu in every map. This is older than the surplus record rotation and was not changed with it. No test runs it. |
| Pass bench saturate mix in the open simulator | `unit_pass_saturate` in the maximum build with seed 3 fails under `make test SIM=verilator`, and stands in the block's known-issues list for that simulator. Its random stimulus there holds no share to the record size in its 12 builds, so the bench's own check that the mix reached that case fails. Every table and count matched the bench's model. The team simulator's run, which `make test` uses by default, reaches the case and passes. |
| First round's hold in the pass unit's bench | The bench's model follows the hold, the one-word want, the carried remainder, the refusals that leave the list and both start points, and every table matched in the ten runs of the list. Its stimulus barely reaches the hold: a grant cut by it only in `unit_pass_random` (10 times in the minimum build and 84 in the default, all cut to nothing, never in the maximum build), and a carried remainder 1 to 168 times a run. The bench counts these and does not fail on a zero count. The hold and the carry are run at the top level by `dba_surplus_reserve` in the three builds. |
| Whole-build proof | The map-within-frame proof runs on the layout unit with the pass unit's output contract assumed. That contract is asserted in simulation only. |
| Not run | Layout, equivalence and gate-level runs of this block, and coverage in the open simulator. The test plan's cover points are counted from the tests' own reports over the whole list, and `make test` fails on one never hit. |
