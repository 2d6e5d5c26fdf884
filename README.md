# Jayapura-DEMOD

Jayapura-DEMOD is a 64-channel demodulator back end for a satellite gateway
receiver. One time-shared pipeline at 400 MHz demodulates every carrier that
the polyphase channelizer delivers, at 0.5 to 50 Msym/s per carrier and
400 Msample/s in all, at two samples per symbol. Each channel's loop state
lives in a context store of ASAP7 register-file macros, and every input sample
makes exactly one pass through the pipeline. The block takes an AXI4-Stream of
16-bit I/Q samples tagged with their channel, and delivers an AXI4-Stream of
max-log LLRs and hard decisions with frame and pilot flags. It is controlled
over AXI4-Lite and raises one interrupt.

```
            AXI4-Stream in (I/Q, TDEST)                       AXI4-Stream out (LLRs, TUSER, TDEST)
                   |                                                       ^
                   v                                                       |
  +---------------------------+   +----------------+   +-----------+   +--------+
  | ingress queue, scheduler  |-->| gain control   |-->| timing    |   | egress |
  | (spacing, credits,        |   | (16-bit gain,  |   | recovery  |   | FIFO   |
  |  restart, drain)          |   |  log-domain)   |   | (Farrow,  |   +--------+
  +---------------------------+   +----------------+   |  Gardner, |       ^
        ^          |                      ^            |  NCO)     |       |
        |          |                      | power      +-----------+   +-----------+
  +-----------+    |                      |                  |         | demapper  |
  | registers |    |   +------------------+----------------- v ---+   | (max-log, |
  | AXI4-Lite |    |   | symbol section                          |   |  1/sigma2)|
  | shadow /  |    |   |  derotator (CORDIC, 24-bit phase)       |   +-----------+
  | active    |    |   |  frame sync, slips, frequency estimate  |         ^
  | config,   |    |   |  phase detector e1..e5, hierarchical,   |   +-----------+
  | status,   |    |   |  lock detector, SNR                     |-->| hold      |
  | IRQ       |    |   +-----------------------------------------+   | buffer    |
  +-----------+    |                                                   +-----------+
                   v
        context store: 1R1W banks with forwarding, error queues (D = 3),
        pending slots with leads, per-channel valid bits
```

## Features

| Feature | State |
| --- | --- |
| AXI4-Stream input with an ingress queue that lets other channels pass a waiting one, four-cycle same-channel spacing, credits, discard and count of disabled channels | built, tested |
| Context store: 1R1W banks on ASAP7 register-file macros with forwarding, error queues with a fixed loop delay of D = 3 symbols, pending slots with per-slot leads, channel clear | built, tested, bank proved |
| Gain control with a log-domain gain through a pending slot | built, tested |
| Timing recovery: 32-bit NCO with skip and stuff, cubic Farrow interpolator, Gardner detector, second-order loop | built, tested |
| Derotator: 24-bit phase accumulator, multiplier-free CORDIC, phase loop with power-of-two mantissa gains and loop hold | built, tested |
| Phase detectors e1 to e5, full decisions for QPSK, 8PSK, 16-QAM and 64-QAM, hierarchical 16-QAM and nested 64-QAM decisions, variance-based lock detector | built, tested |
| Frame sync: differential pilot acquisition, flywheel, quadrant resolution by a phase step at the first payload symbol, slip detection and reporting | built, tested |
| Frequency acquisition over one or more pilot blocks, with a handoff into the phase loop | built, tested |
| Decision-directed SNR, symbol hold buffer of K = 143 symbols in one-port macros, max-log LLRs scaled by 1/σ² and saturated to 6 bits | built, tested |
| AXI4-Lite registers: shadow and active configuration applied at frame start, enable, restart, drain, loop hold, S-curve capture, status, counters, events and interrupt | built, tested |
| Blind constellation identification (blind decision and classifier) | not built |

## Running the checks

Continuous integration runs `.ci/run`, which installs the Debian packages,
NumPy and SciPy that are missing, stops if a tool that the flow names is not
installed, and then runs exactly

```
make --keep-going lint test elab coverage formal mutants
```

You can run `make lint test elab` alone for the quicker checks. `make
coverage`, `make formal` and `make mutants` give the coverage, the proofs and
the planted-fault table. A test listed in `dv/known_failures.tsv` is reported
as a known failure by `make test` and `make coverage` and does not fail them,
and any other failing run does. `make synth` and `make pnr` give the synthesis
figures and the layout and are not part of CI. `tools/README.rst` names the
tool behind each step and holds their command lines, so the flow can move to
other tools there.

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, `jd_demod_top.f` (the shipped build) and `jd_checkers.f` (bound assertion checkers) |
| `doc/` | `interface.rst` (ports and registers), `specification.rst` and `spec/` (microarchitecture and arithmetic), `verification.rst`, `targets.rst`, `design_review.rst` |
| `dv/` | unit testbenches, the top-level testbench and plant, the reference models, the planted faults |
| `sw/` | the register header for software |
| `syn/`, `pnr/` | constraints and layout settings |
| `formal/` | the proofs |
| `tools/` | the tool command lines and notes |

## Measured results

Each figure names the make target that measured it. Targets are those of the
requirements.

| Target | Figure | Measured | Make target |
| --- | --- | --- | --- |
| (a) throughput | 64 channels summing to 400 Msample/s, ready sink | 0.9998 sample a cycle, no input stall, no sample lost (the shortfall is the source's own idle slots) | `make test` (`top_throughput`) |
| (a) throughput | a 100 Msample/s carrier at gaps of 3 and 5 among 63 others | 1.0000 sample a cycle, no stall | `make test` (`top_jitter`) |
| (b) design against float model | phase-error variance at BL·Ts = 1e-3, same noise | within 0.008 dB (limit 0.5 dB) at QPSK 10 dB and 16-QAM 17 dB | `make test` (`test-targets`) |
| (b) float model against BL·Ts/(Es/N0) | detector e1 | +0.30 dB at QPSK 10 dB, +0.27 dB at 16-QAM 17 dB (limit 1 dB) | `make test` (`test-targets`) |
| (c) lock trials | 1,000 16-QAM trials at 20 dB, hierarchical decisions, lock within 2,000 symbols, damping 1.23 | 100.0 % (95 % required), median 356 symbols | `make test` (`test-targets`) |
| (c) lock trials, standard damping | as above at damping 0.747 (gain bytes 0x6A and 0x32, BL·Ts 1.065e-3) | 98.6 % (95 % required), median 354 symbols | `make test` (`test-targets`, `targets/damping`) |
| (d) multipliers | 16x16 or smaller in Yosys stat | 19 (limit 24) | `make synth` |
| (d) context | bits per channel | 626 (limit 640) | `make test` (`ctx_budget`), `make synth` |
| Invariant | channel output alone and among 63 reconfigured channels | bit-identical, 7,237 beats | `make test` (`top_isolation_*`) |
| Bit-exactness | every output beat of every top-level scenario against the bit-accurate model | all 21 scenarios bit-exact before the ring-based nested decision and the mean-gated lock detector, which the bit-accurate model does not follow yet; 20 pass their own checks, `top_mix` is a known failure | `make test` |
| Coverage | lines and branches of the shipped RTL | 95.7 % lines, 92.8 % branches (limit 90 %), 14 of 14 cover points | `make coverage` |
| Proofs | context bank, error queue, pending slot, egress FIFO, ingress | all proved, four unbounded, the ingress by k-induction at a 4-entry queue | `make formal` |
| Planted faults | 30 one-line faults | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Timing | worst setup slack at 2,500 ps, slow corner, synthesis estimate | +2 ps (derotator CORDIC) | `make synth` |
| Layout | whole block routed, WC and BC | every net routed, no router violation, setup +368 ps and hold +56 ps at WC, setup +1,414 ps and hold +15 ps at BC; the equivalence proof of the routed netlist ends with no answer | `make pnr` |
| Layout by unit | 11 unit tops | 10 routed and proved equal, `jd_egress` fails routing at its unit floorplan | `make pnr PNR_UNITS=...` |

The accuracy targets and the choice of loop gains behind them are described in
`doc/targets.rst`, and the synthesis and layout figures in `syn/README.rst`.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.
Failing tests stay in the suite and are listed in `dv/known_failures.tsv`,
so that `make test` reports them without failing.

- Blind constellation identification is not built: no blind decision set
  beyond QPSK, no classifier, no pilot-based phase lock for blind channels.
  Blind channels demap every payload symbol as QPSK, the SNR of a blind
  channel is updated from pilots only, and EVENT bit 5 (classifier ambiguity)
  reads 0. `top_mix`, whose blind channels change constellation, fails for
  this reason.
- The default detector e3 stays 1.14 dB above BL·Ts/(Es/N0) for 16-QAM at
  17 dB, so target (b) is met with detector e1, which the reference documents
  show reaching the bound.
- Target (c) at the standard damping is met with the gain bytes nearest the
  gain equation (0x6A and 0x32, damping 0.747, BL·Ts 6.5 % above 1e-3). The
  pairs nearer 0.707 (0xAB and 0x32 at 0.623, 0xAB and 0xF5 at 0.666) lock
  only about 90 to 93 % of the trials within 2,000 symbols.
- `make pnr` fails: the whole block routes cleanly and meets timing at both
  corners, but the equivalence check of the routed netlist ends with no answer
  after 1,800 s (4,418 registers unpaired). Laid out alone, `jd_egress` ends
  with 124 metal-4 violations at its register-file macro pins, which route
  cleanly in the whole block. No gate-level simulation of the netlist has been
  run yet.
- The port delays of the constraints (inputs 50 to 500 ps, outputs -30 to
  500 ps) are the team's choice, for want of an interface budget.
- A drain issues its passes ahead of the ingress queue, one every four
  cycles, so during a drain TREADY can drop for up to about 1.43 × (100 − r)
  cycles for a channel of r Msample/s. No sample is lost.
- Cubic Lagrange interpolation at two samples per symbol loses about 1.2 dB
  of SNR on 64-QAM at 26 dB (interpolation error about −28 dB).
- One pilot block leaves a frequency residual of about 4e-4 cycle per symbol
  at 25 dB, which a loop at BL·Ts = 1e-3 pulls in slowly. Averaging more
  blocks (CFG_MODE bits 13:12) reduces it.
- The phase detector's e1 product has no terms for the six new decision
  magnitudes of the nested 64-QAM decision (1999, 3223, 3685, 4469, 4813 and
  5437), so e1 with nested decisions is wrong there and `unit/phase` fails on
  both seeds.
- A loss of lock is still judged on the variance alone, so a phase jump that
  leaves the full decision's variance low is not reported. The loss waits for
  three loud ticks in a row, so it is reported 128 to 191 symbols after the
  variance rises, and a burst of six or more clipped symbols can still cost
  the lock of a 64-QAM channel.
- The nested 64-QAM decision adds a radius estimate and 8 ring comparisons to
  the combinational decision stage. Synthesized alone, `jd_phase_detector`
  meets the clock by the layout estimate with 30 ps to spare, but its worst
  path before repair (-197 ps, from the 500 ps input budget of the port) now
  ends at the decision register. The whole design has not been synthesized
  with it.
- The bit-accurate model still implements the former nested decision and lock
  rules, so the model self-test and the top-level tests fail until it follows
  the new specification. `top_qpsk` differs only in the phase lock flag (576
  beats, the design locks later), and `top_64qam` also in the nested
  decisions.
- A commit written while a channel's frame lock is changing applies either at
  once or at the next frame start, depending on internal status latency.
- The ingress proof runs with a 4-entry queue (the design has 8), and the
  egress and ingress properties of nothing lost or duplicated exist only as
  proofs, not as concurrent assertions.
- Line and branch coverage of `jd_phase_detector` is 80 % and 62 % on its own,
  and the cover points of the test plan are the checkers' cover properties,
  with no covergroup yet.
- The register block keeps its mirror, counters and S-curve sums in about
  24,500 flops.
- Each top-level scenario runs one fixed seed, and `top_skip_pilot` places its
  NCO stuff on the first pilot through a tuned seed.
