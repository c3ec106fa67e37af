Reference models
================

We check the engine against two C models in ``dv/model``. The bit-exact model
computes every output value, flag and coefficient word of a port block exactly
as the datapath specification defines it, and the testbench calls it over
DPI-C once per block. The double-precision model runs the same delayed block
LMS, decimation and step schedule without any rounding, saturation or operand
truncation. It is the accuracy reference for the echo reduction target.

Both models were written from the datapath and interface specifications alone.

Bit-exact model
---------------

The model holds the whole coefficient pool as one array of 6144 words, written
by ``cec_model_pool_write`` and by the model's own adaptation. A port's taps
are found through the row format of its configuration (base and R), so a
region that the testbench fills over APB is seen by the model at the same
addresses. Every port also has its own history of transmit levels, receive
samples and stored decisions, the errors and marks of its last block, its gear
offset and block count, its sticky flags and the z and estimate values of its
last block.

A call of ``cec_model_block`` runs one slot in the order the hardware does.
The eight symbols are filtered with the words as they were after the previous
slot, then the slot's update is applied to every word of the region with the
errors of the previous block, and last the block's own errors and marks are
stored for the next slot. Every accumulator is checked against 40 bits and the
model aborts if one would wrap.

================================ ======================================================
Function                         Use
================================ ======================================================
``cec_model_init``               engine reset: pool zero, every port off, flags clear
``cec_model_pool_write``         APB write of pool word ``addr`` (bits 23:0)
``cec_model_pool_read``          pool word, zero-extended
``cec_model_configure``          an accepted commit, applied at the block boundary where
                                 it takes effect (mode 0 turns the port off)
``cec_model_block``              one processed block: decisions, soft values and TUSER
                                 bytes of its eight beats
``cec_model_drop``               one dropped block (history-only job)
``cec_model_flags``              sticky flags: bit 0 overrun, bit 1 saturation, bit 2 clip,
                                 bit 3 far-end, bit 4 convergence, bit 5 lock
``cec_model_clear_flags``        clears the flags given in ``mask``
``cec_model_last_z``             z and echo estimate of the last block, Q3.20
``cec_model_lms_word``           one coefficient update, for lane tests
``cec_model_mon_configure``      the MON word of a configuration, applied with it
``cec_model_mon_status``         a status word by its byte offset (0x14 to 0x3C), with
                                 LOCK_STATUS (0x24) and RX_LEVEL (0x2C) taken from the
                                 loops and AFE_STATE (0x28) from the interface status
``cec_model_mon_marks``          far-end marked blocks of the port so far, for tests
================================ ======================================================

The SystemVerilog imports are in package ``cec_model_pkg``. The output array of
soft values is named ``soft_value`` there, because ``soft`` is a keyword of
SystemVerilog. The C header also offers helpers that are not imported over DPI:
``rnd``, ``rnd_even``, ``sat``, the slicer, R and the word-to-tap map of the row format, and a
port's gear offset.

Port life cycle
~~~~~~~~~~~~~~~

Enabling a port that is off clears its history, decisions, errors, block count
and gear offset, and keeps the pool and its sticky flags. Samples, levels and
decisions from before the enable then read as zero, which is what the FILL
masking of the hardware gives. A new configuration of a running port keeps the
history, block count and gear offset, and its first block applies no gradient.
A dropped block enters the history, stores zero decisions and errors with the
dropped mark, counts for the block number and the gear offset, sets the overrun
flag and leaves the pool alone. The gear offset steps as the datapath
specification gives it (Arithmetic), so the block that brings the count of
blocks since the last step to the interval still uses the old offset.

The CLIP hold is kept as a count of blocks still to be held. A block with a
clipped sample of its own sets it to six, and any other block is clipped while
the count is above zero and counts it down. Dropped blocks take part exactly
as processed ones do, an enable clears the count with the rest of the port, and
a new configuration keeps it. A held block is clipped in every respect, so it
carries TUSER bit 4, sets the clip flag, marks the next slot for no gradient,
passes CLIP to the loops and the monitors, and may step the AFE gain down but
not up.

The model also fixes a few points that the specification leaves open:

* A clamped echo estimate sets both the port's saturation flag and the beat's
  saturation bit.
* A dropped block that is clipped, by its own samples or by the hold, carries
  CLIP in its marks beside the dropped mark.

Timing and gain loops
~~~~~~~~~~~~~~~~~~~~~

``cec_model_loops.c`` holds every port's loop state as the datapath
specification defines it, beside the block model. ``cec_model_block`` calls it
twice. Before filtering it scales the bus samples back to the gain at enable
with the AFE gain position that the port's earlier commands have reached, and
takes the block's raw peak and clip. A block clips on a full-scale bus sample or
on a clamp of the compensation, and a clamp also sets the saturation flag.
After the slicer it runs the precursor detector and PI filter with the phase
window, the AGC against the mean level 2^(P+9) and the AFE gain step with its
hold-off of two blocks, and it stores the block's command. It returns the flags
of the block, LOCK for a refused phase command and SAT for a clamp of g, and
keeps EDGE and CLAMP in the loop state for LOCK_STATUS. The adaptation asks it which
equalizer taps MODE.REF and MODE.HOLD keep in the block, and a dropped block
raises the port's drop count there.

================================ ======================================================
Function                         Use
================================ ======================================================
``cec_model_loop_config``        LOOP register word of the port's configuration
``cec_model_lock_config``        LOCK register word (WINDOW and CENTER), applied with it
``cec_model_ref_config``         REF and HOLD of the port's MODE register, applied with it
``cec_model_loop_command``       command of the last block, bits 1:0 phase and 3:2 gain
``cec_model_rx_gain``            AFE gain position n that compensated the last block
``cec_model_loop_status``        status words LIVE_GAIN to LOOP_ACC
``cec_model_lock_status``        status word LOCK_STATUS
``cec_model_rx_level``           status word RX_LEVEL
``cec_model_afe_enable``         AFE_STATE: an accepted enable clears it
``cec_model_afe_stop``           AFE_STATE: a stop, after which no strobe is taken
``cec_model_afe_request``        AFE_STATE: the loops' state write of a block, with the
                                 block's command
``cec_model_afe_symbol``         AFE_STATE: a strobe taken, by symbol number in the run
``cec_model_afe_status``         status word AFE_STATE
================================ ======================================================

An enable marks the port's loop state for a fresh start and clears the
interface's n and the commands on their way. The state itself, and so the status
words, stay as the last run left them until the first block of the new run
reaches the loops, which is block 0 or, when block 0 was dropped, the next
processed block. A training block runs at GAIN and keeps the AGC's g for the
next data-mode block. A dropped block raises the port's drop count
(saturating at 3), and the next processed block takes and clears it, so
symbol -1 is used only after no drop and the gain hold-off only after at most
one, however long the run of drops.

Every block that reaches the loops adds its raw peak to the RX_LEVEL group, and
the block that starts the loop state afresh also starts the group with every
field at zero, so a dropped block 0 leaves the last run's word in place.

AFE_STATE changes with events whose order only the engine's cycles give, a
strobe against a loop state write, and the block model runs a block only when
its beats have left the engine. The model therefore keeps the interface's n and
its pending commands apart from the loop state, and the testbench applies the
enables, stops, loop state writes (with the model's command of the block) and
strobes to it in the order of their cycles before it compares a read. The n of
this part and the n that compensated each block are the same count taken at
different times.

Monitors
~~~~~~~~

The monitor part of the model (``cec_model_mon.c``) follows the Monitors section
of the datapath document. ``cec_model_block`` hands it the block's z, echo
estimate and gradient errors after the eight symbols are decided, and it
returns the far-end mark and the flags to set. The mark goes into the block's
marks, so the next slot applies no gradient, exactly as for a clipped block. A
block restarts the state when it is block 0 after an enable or the first block
under a new configuration. A dropped block restarts the state under the same
rule and changes nothing else, so the status words then read zero until the
next processed block. The MON word is kept through an enable, and the state is
kept while the port is off. With MON at its reset value of zero no block is
marked and no convergence flag is set, so the other tests see the model as
before.

Double-precision model
----------------------

The double model simulates one port in its own structure
(``struct cec_double_port``) with no pool. Its coefficients are in real units:
echo taps in full scale per level, equalizer taps as plain gains with a unit
cursor of 1.0, feedback taps in levels per level. It takes the same 16-bit
receive codes and transmit levels as the bit-exact model, and it has the same
rules for enable, new configuration, drops and clipped blocks, the CLIP hold
included. The hold length is the port's ``clip_hold``, which
``cec_double_reset`` sets to ``CEC_DOUBLE_CLIP_HOLD`` (6), and a caller can
change it after the reset (0 gives no hold). Each update adds
2^-step times the gradient, scaled by the same power of two that the stored word
formats imply, so both models run with the same steps.

Its loops follow the same rules in real numbers: the receive path divides by
the AFE gain exactly, a block clips when a scaled sample would pass full scale
(nothing is clamped), and the detector, the AGC and the gain steps with their
hold-off and drop count use the same shifts and thresholds. Its configuration
carries REF and HOLD and holds the same equalizer taps, and the LOCK word, whose
window it applies as the bit-exact model does. It keeps EDGE and CLAMP, and
``refused`` marks a block whose phase command the window refused.
It counts the RX_LEVEL groups from the raw peaks as the bit-exact model does,
restarted by the first block of a run that is not dropped, and
``cec_double_rx_level`` returns the word, which ``make model-test`` compares
with the bit-exact model's after every block of its random cases. Its pending
gain steps stand in ``rx_delta`` without their phase parts and block numbers,
so it has no AFE_STATE.

The configuration also has ``echo_follow``, which is no register field and
which the engine does not have. It is a trial of moving the echo taps with the
timing loop: with it set, the update after a phase command adds
c (h(i+1) - h(i-1)) / 128 to every echo tap, with c = +1 after a later command
and -1 after an earlier one. It is zero in every run but ``loop_run
--echo-follow``, and the datapath document gives its results (Residual echo
after phase commands).

================================ ======================================================
Function                         Use
================================ ======================================================
``cec_double_reset``             clears the port, coefficients included, and sets the
                                 hold length to six
``cec_double_configure``         same rules as ``cec_model_configure``
``cec_double_block``             one block: decisions and soft values, with z and the
                                 estimate left in ``last_z`` and ``last_est``
``cec_double_drop``              one dropped block
``cec_double_rx_level``          status word RX_LEVEL in the bit-exact model's format
================================ ======================================================

Self-test
---------

``make model-test`` builds ``test_model`` and prints one line per failed check
and a closing count. The directed checks use values worked out by hand from the
specification's formulas, which are written next to each expected value. They
cover rounding and saturation at their corners, the slicer of every PAM order
at ties and clamps, the placement of the four worked examples of the row
format, single coefficient updates with leakage and step, a two-tap echo over
three blocks (the filter sees the words before the slot's update, the update
uses the previous block's errors), the slots that apply no gradient, re-enable,
a feedback tap in data mode, saturation flags, the gear offset and the monitors
(block powers, rounding and clamping of the averages, the far-end mark on both
sides of its threshold, clipped and restarting blocks, and the convergence
count and flag), the CLIP hold (a clipped block and eight clean ones, a second
clip three blocks on, a clean and a clipped dropped block, an enable and a new
configuration inside the hold, and the AGC, the MSE average and the AFE gain
step through it), symbol -1 and the gain hold-off after runs of 1 to 33
dropped blocks, the hysteresis of the phase accumulator after a command, the
phase window (refusals later and earlier at the edge, a command back towards
CENTER, the offset from CENTER taken modulo 2^16 on both sides of the wrap,
WINDOW = 0, and EDGE and the LOCK flag block by block), the integrator at the
window edge in both models (refused later commands with I1 positive and
negative, refused earlier ones with I1 negative and positive, and sent
commands that keep I1), the AGC's CLAMP at both
ends of g, on 2^18 - 1 exactly and with AGC_ON clear, a new run clearing EDGE
and CLAMP (also after a dropped block 0), and the equalizer taps that REF and
HOLD keep in each mode. The double model's hold is checked on three of the
same sequences and at length 0.
Six small random cases then run both models side by side for
400 blocks, and the z difference over the second half must stay 30 dB below the
receive power. In data mode the decisions must agree on 99% of the symbols.

The last run of ``make model-test`` gave 971 passed and 0 failed.

Echo training run
-----------------

``make echo`` runs the echo reduction target of the requirements on both models
and exits nonzero when a case misses it. The run takes the default step, gear,
leakage and decimation values from the ``CEC_RST_*`` definitions, so it always
measures the reset configuration.

================================= =================================================
Setting                           Value
================================= =================================================
taps                              Nec 80 (256 where the table says), Nff 24, Nfb 8
equalizer                         frozen, unit cursor at f(0) (word 2^22)
mode, gain                        echo training, g = 256 (1.0)
transmit levels                   uniform random, PAM-4, 8, 16 and 32
echo paths                        up to 80 symbols, scaled to the peak in the table
receive sample                    round(echo + noise), clipped to 16 bits
noise                             Gaussian, 70 dB below the echo power
length                            60,000 symbols from zero echo coefficients
measurement                       symbols 58,000 to 59,999
================================= =================================================

The echo reduction is 10 log10 of the echo power over the power of z, both in
the measurement window. A case passes with at least 60 dB from the bit-exact
model and at most 1 dB between the two models. The paths are a random response
decaying over 20 symbols (decay80) and over 6 symbols (decay24), a random
response without decay (flat80), a hybrid with a strong main pulse and a
ringing tail (hybrid), and a fast decay with a reflection near lag 60 (bridge).

Results of ``make echo`` with the formats and the update rounding of the
datapath specification, and the reset steps 2 to 7 with gear interval 1024:

======== ==== ======= ===== ========== ========== ========== ======
Path     Nec  PAM     Peak  Bit-exact  Double     Difference Result
======== ==== ======= ===== ========== ========== ========== ======
decay80  80   PAM-4   0.40  69.16      69.41      -0.24      pass
decay80  80   PAM-8   0.40  69.62      69.86      -0.24      pass
decay80  80   PAM-16  0.40  69.23      69.69      -0.46      pass
decay24  80   PAM-4   0.30  69.46      69.82      -0.36      pass
decay24  80   PAM-16  0.30  68.89      69.29      -0.41      pass
flat80   80   PAM-4   0.50  69.39      69.66      -0.28      pass
flat80   80   PAM-16  0.50  69.57      69.69      -0.13      pass
hybrid   80   PAM-4   0.40  69.67      69.93      -0.26      pass
hybrid   80   PAM-16  0.40  69.32      69.44      -0.13      pass
bridge   80   PAM-4   0.50  69.62      69.82      -0.20      pass
bridge   80   PAM-8   0.50  69.54      69.77      -0.24      pass
bridge   80   PAM-16  0.50  69.68      69.82      -0.15      pass
decay80  80   PAM-32  0.40  69.42      69.65      -0.22      pass
hybrid   80   PAM-32  0.40  69.05      69.25      -0.20      pass
decay80  256  PAM-4   0.40  68.68      69.65      -0.97      pass
decay80  256  PAM-16  0.40  68.39      69.44      -1.05      FAIL
decay24  256  PAM-4   0.30  69.22      69.68      -0.46      pass
decay24  256  PAM-16  0.30  68.49      69.11      -0.62      pass
flat80   256  PAM-8   0.50  69.09      69.83      -0.74      pass
hybrid   256  PAM-32  0.40  68.90      69.62      -0.72      pass
bridge   256  PAM-16  0.50  68.57      69.21      -0.64      pass
======== ==== ======= ===== ========== ========== ========== ======

Every case reaches 60 dB, and one 256-tap case misses the 1 dB match by 0.05
dB, so ``make echo`` fails. ``make test`` runs the same cases in two parts,
``make echo-default`` (the 80-tap rows) and ``make echo-256`` (the 256-tap
rows), and ``echo-256`` is listed as a known failure. The 256-tap cases are the
long canceller on paths of at most 80 symbols, where the taps past the path
must settle at zero.

The first formats, with echo words in full scale per level and steps 7 to 12,
missed on every case. The echo loop gain grew with the transmit level power, 17
times larger at PAM-16 than at PAM-4, so no single start step suited both, and
at PAM-8 and above the echo multiplicand was too coarse for echoes peaking
below half full scale, so the bit-exact model settled 3 to 12 dB short of the
double model. Scaling the echo taps by the PAM order fixed both, and the steps
were moved to 2 to 7 to match.

With the update rounded half up, the fourteen 80-tap cases run at 256 taps
(``echo_run --nec=256``) ended 0.56 to 2.08 dB from the double model, and 1.11
to 3.32 dB with the noise 75 dB down. Two changes of the update rounding were tried in
the model. A dithered rounding, which adds a pseudo-random fraction of a step
before the shift, was worse by up to another 0.7 dB, because the dither adds
noise to every word in every block. Round half to even brought the 256-tap
cases to 0.46 to 1.05 dB (the table) and the 80-tap cases to 0.13 to 0.46 dB,
and it is what the specification now defines. Two limits remain, and both
come from the word formats. The 20-bit echo multiplicand leaves a
quantization floor that the double model does not have, and it accounts for
roughly half of the remaining difference (a modified copy of the model that multiplies by
the whole 24-bit word, which the array cannot do, ends 0.26 to 0.60 dB from
the double model). The rest comes from updates that still round to zero once the
step is fine. With the noise 75 dB down the 256-tap cases end 0.73 to 1.69
dB from the double model (``echo_run --noise-db=75``).

Closed-loop run
---------------

``make loop-run`` (outside CI) runs ``loop_run``, the double model with its
timing and gain loops closed through a plant built like the testbench's. The
plant reads the RLC loop responses of the test cases at 64 phases per symbol,
takes each command from the first symbol of the block three blocks on, and
adds Gaussian noise. Each case goes through the bring-up of the datapath
document: equalizer acquisition with the timing loop off for 8,192 blocks,
echo training for 7,680 blocks (180 more than the bring-up asks for), and data
mode for 20,480 blocks, after which
a phase or level step is applied and followed for 20,480 more. It prints the
phase, the MSE, the mean detector output, the residual echo below the echo
(both taken through the equalizer taps that filtered each block, as the
bring-up test takes them), the numbers of phase and gain commands and of
clipped blocks, and the decision errors against the far-end symbols of each
stage, and how many blocks after the step the phase and the MSE came back. For
data mode it also prints the change of the echo that one phase step makes, the
residual echo over blocks 256 to 1023 (the bring-up test's window) and the
lowest residual echo of any 768 blocks.

The default list, ``steps``, covers the five loops, PAM-4, 16 and 32, 0, 8
and 16 feedback taps and four steps, then phase steps of the line at PAM-4
with 8 feedback taps, and last the trial of ``--echo-follow`` at PAM-4 (phase
steps with 0, 8 and 16 feedback taps and steps of the line). That makes 230
cases and takes about 1.5 minutes on one core. The data-mode figures of the
datapath document come from the cases without ``--echo-follow``. The
Mueller-Muller forms that the datapath document compares were run with the
same harness on earlier versions of the double model, which are not kept.

The run sets the steps from the constellation and the loop's level as the
bring-up table does, and exits nonzero when the phase leaves the plant's range
of one symbol either way. A case that does so fails its list, and the list
names it at the end of its output. In ``steps`` no case does so at seed 1,
but the 6 km case at PAM-4 without feedback taps and a phase step of four
late does at other seeds (datapath document, Data-mode figures). The ``window`` list makes an exception of its runs without
a window and ``burst`` of its runs without the CLIP hold, because those runs
are there to show the phase leaving the range, and they print it instead. The
run also prints the largest magnitudes of z, the echo
estimate, gz, y and the taps in each stage, and the g that the port needs.
``loop_run`` also takes one loop file and options such as ``--pam``,
``--nfb``, ``--snr``, ``--thresh``, ``--step-phase``, ``--step-db``,
``--line-step`` (the phase step moves the far-end signal and not the echo),
``--open`` (timing loop off in data mode), ``--ec-extra`` (added to the
data-mode echo step shift), ``--echo-follow`` (the trial above, in data mode),
``--phase-hold[=GAP]`` (a trial of bring-up software in data mode: once LOOP_ACC
has come half way to a step, a LOCK window of one step whose edge is the
present position refuses that step, and two refusals fewer than GAP blocks
apart, 128 unless given, or two in a row with the MSE 10 dB over its mean,
restore the configured LOCK for at least 1,024 blocks),
``--afe-gain=LOW,HIGH`` (AFE_GAIN_ON with RAW_LOW and RAW_HIGH in data mode),
``--window=W`` (LOCK with WINDOW = W from step 2 on, and CENTER the phase
position at the end of step 1), ``--seed``, ``--trace`` and ``--echo-trace``
(residual echo and phase commands of every 256-block window). With a window
each data-mode stage also prints how many phase commands it refused.

The default run leaves out step 0 of the bring-up and uses the unit cursor, so
the datapath document's data-mode table keeps its figures. These options add
the rest:

======================== =====================================================
Option                   Effect
======================== =====================================================
``--level=HIGH[,QUIET]`` step 0 with RAW_HIGH = HIGH, ended after QUIET blocks
                         (64 unless given) without a gain command. The later
                         stages see the same symbols and noise as without it.
``--cursor=WORD``        f(REF) of step 1, with GAIN scaled to match, or
                         ``auto`` for the bring-up rule (2^23 - 1 above an
                         estimate of 2^16)
``--burst=N[,DB]``       N blocks with DB over full scale (6 unless given)
                         added after 20,480 data blocks, in place of a step,
                         and the recovery of the MSE and the decision errors
                         after them. ``--burst=N,off`` adds nothing but keeps
                         the same symbols and noise, as a reference run.
``--clip-hold=H``        length of the CLIP hold, 6 (the engine's) unless
                         given, and 0 for no hold
``--level-far-end-off``  the far end silent during step 0, as for a port
                         whose far end has not started (design review L-30)
``--rx-db=DB``           the receive level changed by DB (negative for a
                         quiet path), far end, echo and noise alike
``--conv=EXP``           step 1 ends as in the bring-up, once a 16-block MSE
                         average (MSE_AVG = 4) has stayed below 2^EXP for 256
                         blocks in a row and ``--acquire`` blocks have run,
                         and a port without it by block 16,384 fails the run.
                         ``auto`` takes EXP from the formula as the interface
                         document does
``--residual=F``         prints the datapath formula's MSE with this F, and
                         every data-mode MSE figure against it
``--agc-track=S``        AGC_STEP in data mode, or ``+N`` for N steps above
                         that of steps 1 and 2
======================== =====================================================

The stage lengths ``--acquire`` (256 to 16,384 blocks), ``--train`` and
``--data`` (256 to 262,144 blocks) are checked, and a run outside them is
refused with a message. A stage shorter than a figure's span takes that figure
over the blocks it has, so the references before a step come from at most the
last 2,048 and 4,096 data blocks, and the 4,096-block means are left out below
4,096 data blocks. For the first 1,024 data-mode blocks the run prints the MSE
over blocks 768 to 1,023 and 256 to 1,023 and the decision errors from block
256, which are the windows that the bring-up test checks on the port that
enters data mode last.

``make loop-run`` takes another list in ``LOOP_LIST``. ``level`` runs the
level steps of 3 dB at PAM-4 to PAM-32 without step 0 and with 64 and 256
quiet blocks, ``burst`` runs bursts of 1 and 8 blocks without step 0 and with
it, with the hold and with ``--clip-hold=0``, and adds PAM-4 on every loop
with seeds 1 to 4, with the burst on and off. ``gain`` runs every case without
a step at both cursors, and PAM-16 on the 1,200 m loop through a receive path
10 dB quiet, and ``snr`` runs every case with step 0 and the cursor
rule at SNRs of 25 to 40 dB and at the default noise. ``seeds`` runs the
bring-up test's two 1,200 m ports with 8 feedback taps (PAM-4 and PAM-16) with
step 0, the cursor rule, step 1 ended on CONV and 4,096 data blocks at seeds 1
to 100. PAM-16 runs again at AGC step 5 (``--agc-step=5``), at that step with
one more in data mode, and with ``--agc-track=+2``. Step 5 is the nearest step
to the bring-up test's estimate of GAIN, which the test used before the AGC
step rule of the interface document. Each set closes with the ranges of its MSE figures against the formula and the
counts of the seeds that miss the bring-up test's MSE and decision checks. They
take half a minute (``gain``) to four minutes (``burst``) each.

``hold`` runs the residual-echo cases of the data-mode figures (PAM-4 on every
loop, PAM-16 on the 300 m and 1,200 m loops, 0, 8 and 16 feedback taps, seeds
1 to 4) without and with ``--phase-hold``, then the cases of ``steps`` and the
window pairs of ``window5`` with it.

``window5`` runs the phase steps of four late and early at PAM-4 on every loop
with 0, 8 and 16 feedback taps, once with a window of 5 and once without one.
A case fails when the run with the window misses a phase-step figure of the
datapath document (back within one step by block 1,024, the MSE within 1 dB
from block 2,816) that the run without it meets. ``silent`` runs step 0 with
256 quiet blocks on the 300 m loop at PAM-4 to PAM-32 with 8 feedback taps,
once with both ends on and once with ``--level-far-end-off``, each with and
without the CLIP hold, and then a far-end rise of 3 dB. It fails when a block
clips after the rise of a run with both ends on, or when step 0 with the far
end silent makes a gain command, which the echo alone never asks for on that
loop. The runs with the far end silent show what the rise then does to a port
(design review L-30). Both lists take under a minute.

The MSE figure after a step is the first block from which the mean over the
next 4,096 blocks is at most 1 dB above the mean of the 4,096 blocks before
the step. It does not check that the MSE stays there, and on the longer loops
the 4,096-block means of steady data mode already vary by up to 3 dB.

Phase window run
~~~~~~~~~~~~~~~~

``make loop-window`` (outside CI) runs the phase step of four late on the 6 km
loop at PAM-4 with 0, 8 and 16 feedback taps and seeds 1 to 6, once without a
window and once with a window of 3 steps. It also runs the same step on the
300 m loop with a window of 3, which the step passes. It fails when a run with
a window leaves the plant's range, or when a 300 m run counts no refusal. The
whole list takes about a minute on one core.

In step 1 the timing loop is off, so CENTER is 0 in every run. Without a
window the loop that comes back settles 4 or 5 steps early of CENTER, so a
window of 3 cannot hold the whole step. Every run with the window ended with
PHASE_POS at -3 and the AFE at +1, one step late of its phase in step 1, after
88 to 173 refusals in the 20,480 blocks after the step. "Back" below is the
runner's figure, the first block from which the phase stays within one step
of its mean before the step. Runs that ended one step late of a mean below
zero do not meet it.

===== ===== =================================== ===================== =========
Nfb   Seed  No window                           Window 3              Refused
===== ===== =================================== ===================== =========
0     1     back by block 1,024                 not back              167
0     2     back by block 512                   back by block 512     136
0     3     back by block 1,280                 back by block 1,280   124
0     4     ran away (75 range errors)          back by block 9,728   88
0     5     ran away (87 range errors)          not back              141
0     6     ran away (83 range errors)          back by block 7,680   91
8     1     back by block 256                   not back              164
8     2     back by block 256                   back by block 256     129
8     3     back by block 512                   back by block 512     120
8     4     back by block 768                   back by block 768     129
8     5     back by block 512                   not back              173
8     6     back by block 512                   back by block 512     108
16    1     back by block 256                   not back              164
16    2     back by block 512                   back by block 512     128
16    3     back by block 512                   back by block 512     121
16    4     back by block 512                   back by block 768     131
16    5     back by block 512                   not back              173
16    6     back by block 1,024                 back by block 1,024   106
===== ===== =================================== ===================== =========

In the three runs that ran away without a window, the window first stopped the
loop at the late edge (PHASE_POS +3, the AFE seven steps late), where it
refused later commands for about 6,500 to 9,500 blocks. The loop then turned
and ran to the early edge (``--trace=512``, traced with the AGC step rounded
to the nearest, before the bring-up rule). On the 300 m loop the step past the
window left PHASE_POS at -3 with 117, 115 and 115 refusals for 0, 8 and 16
feedback taps.

Options
~~~~~~~

``echo_run`` accepts ``--ec-start``, ``--ec-final``, ``--gear``, ``--decim``,
``--nec`` and ``--noise-db`` to try other settings, and ``--trace`` prints the
reduction of both models over every 10,000 symbols. The header of the output
says when a setting was overridden, and such a run does not measure the target.
