Front-end datapath
------------------

The front end takes the 12-bit tuner samples at the input rate and delivers 16-bit samples at
the elementary rate. The blocks are placed in this order: input-rate check, DC removal, IQ
imbalance correction, NCO mixer, Farrow resampler and AGC. DC and IQ imbalance come from the
tuner, so they are removed before any frequency shift. The AGC sits at the output, where it
sees exactly the samples that the time synchronizer and the FFT see, and where clipping is
counted. Every step below is exact integer arithmetic, and a model that follows it
reproduces every output sample and every status value bit for bit.

Notation: x >> s is an arithmetic shift (floor division by 2^s), round_s(x) is
(x + 2^(s-1)) >> s, sat_N(x) clamps x to the N-bit signed range and mod is the non-negative
remainder. Accepted input samples are numbered j = 0, 1, ... from the end of the datapath
reset, and output samples n = 0, 1, ... in the same way.

Ports
~~~~~

The ports of ``cpd_fe`` are listed in the following table.

============ ====================== =======================================================
Port         Modport                Use
============ ====================== =======================================================
``clk``      input                  Clock
``rst_n``    input                  Datapath reset, synchronous, active low
``cfg_bus``  ``cpd_cfg_if.fe``      Configuration and ``loops_open`` in, ``fe_status`` and
                                    ``fe_events`` out
``in``       ``cpd_sample_if.snk``  Tuner samples, ``WIDTH`` = ``IN_W`` (12)
``out``      ``cpd_sample_if.src``  Elementary samples, ``WIDTH`` = ``ELEM_W`` (16)
``loop``     ``cpd_loop_if.fe``     Corrections, boundaries and restart requests in,
                                    ``restart`` out
``dc``       ``cpd_dc_if.fe``       Held carrier and hold terms of each symbol out, DC
                                    reports of the estimator in
============ ====================== =======================================================

Input-rate check
~~~~~~~~~~~~~~~~

A strobe is accepted when no strobe was accepted in the three clocks before it. Any other
strobe is dropped, and ``fe_events[EV_INPUT_RATE]`` pulses in the clock after it. The first
strobe after the datapath reset is always accepted, including one in the first clock.

The stages behind the check take the datapath reset and the restart from one register of
the front end, so they enter and leave the datapath reset a clock after the check. An
accepted sample reaches them a clock after its strobe, when they are already out of reset.

DC removal
~~~~~~~~~~

An accepted sample (x_I, x_Q) is placed in the 16-bit front-end word u = 8x, which leaves
one bit of headroom for the rotation and the IQ gain. I and Q are treated alike, each with
its own 40-bit accumulator A, 16-bit correction L and 40-bit mean M (16 integer and 24
fraction bits):

.. math::

   D_j = \begin{cases} \texttt{dc\_value} & \texttt{dc\_override} \\
                       L_j & \text{otherwise} \end{cases}
   \qquad a_j = \mathrm{sat}_{16}(u_j - D_j)
   \qquad e_j = \mathrm{sat}_{16}(u_j - (A_j >> 24))

.. math::

   A_{j+1} = \begin{cases} \texttt{dc\_value} \cdot 2^{24} & \texttt{dc\_override} \\
                           A_j & \texttt{dc\_freeze} \\
                           \mathrm{clamp}(A_j + \Delta_j \cdot 2^{16}) & g_j \text{ and } j = J - 1 \text{ of a report} \\
                           A_j + e_j \cdot 2^{24 - s_j} & \text{not } g_j \\
                           A_j & \text{otherwise} \end{cases}

.. math::

   M_{j+1} = \begin{cases} \texttt{dc\_value} \cdot 2^{24} & \texttt{dc\_override} \\
                           M_j + \mathrm{sat}_{16}(u_j - (M_j >> 24)) \cdot 2^{10} & \text{otherwise} \end{cases}

L is loaded with ``dc_value`` during the datapath reset and in every clock with
``dc_override`` set, and at sample J of every framed boundary, with J = b_e + ``NCO_LEAD``
as for a DC entry (section `DC reports`_), it takes A_J >> 24 unless ``dc_freeze`` is set or
J < 2^13. L_j is therefore A >> 24 as it stood at the last such sample, and the preset
until the first framed boundary of a run from input sample 2^13 on. A mean of fewer samples
than a useful period is off by more than a carrier's amplitude, about 512/sqrt(j/2) input
LSB at a complex input RMS of 512 LSB after j samples, so the preset serves better until
then. Every FFT window lies between two such samples, so it sees one constant D, and the whole
error of D stays on the carrier at 0 Hz when the offset is a whole number of carriers. The
samples themselves are corrected by D, while the loop follows its own error e.

The loop gain is 2^-s_j per sample. The gears start at sample J of the first framed
boundary of a run (``loop.boundary`` with ``loop.bnd_framed``, J as for a DC entry), where the
word includes the offset that the loop has found. Before that sample the count c stays at 1
and s_j = ``dc_shift`` + 8. From that sample on, s_j = min(``dc_shift`` + 8, floor(log2 c_j))
in every sample without h_j, and every such sample that takes the loop term (the fourth case
above) adds 1 to c up to 2^23. A sample with h_j that takes the loop term (h_j without g_j)
takes it at the gain 2^-(``dc_shift`` + 8) and leaves c unchanged, because a fast gear would learn the pilot near
0 Hz that the hold decision names (section `Pilot at 0 Hz`_) whenever its step does not
return or the hold turns off. The count c is 1 after the datapath reset and a restart, and
``dc_override`` sets it to 2^23, so a value that software has written is never overwritten by a
fast gear. The gain starts at 1 and halves at every power of two of c, which keeps A >> 24
close to the mean of every sample that the gears have taken, and from c = 2^(``dc_shift`` + 8)
on it stays at 2^-(``dc_shift`` + 8), which is reached after 2^20 input samples at the reset
shift of 12 (126 symbols in the 8 MHz mode). ``dc_freeze`` and a hold (g_j) stop the count
with the loop. When L takes A_J >> 24, the front end also keeps the age q = min(floor(log2
c_J), ``dc_shift`` + 9) of that value, also when ``dc_override`` makes it ``dc_value`` (c is
then 2^23). q is 0 after the datapath reset and a restart.

``dc_value`` is ``dc_i_value`` or ``dc_q_value`` in front-end LSBs (input LSB / 8). A and M
are loaded with ``dc_value`` · 2^24 during the datapath reset and in every clock with
``dc_override`` set. clamp limits A to the 40-bit signed range. Outside a report A >> 24
never leaves the range of the samples it follows. M is the mean of the uncorrected input with a
gain of 2^-14 per sample, about two symbols, and is used only by the report update below.
``dc_freeze`` does not stop it.

Zone near 0 Hz
^^^^^^^^^^^^^^

A tuner DC cannot be told from the data carriers next to 0 Hz, because over a useful period
the mean of the input is their value. The estimate that the gears reach after K symbols is
therefore off by about one carrier's RMS amplitude divided by sqrt(K), 8.8/sqrt(K) input LSB
at a complex input RMS of 512 LSB, whatever the tuner DC, and once the gears have ended it
stays off by about 8.8/sqrt(2T) input LSB, with T the loop's time constant in symbols. L is
constant over every FFT window, so at a whole number of carriers of offset that error lies on
the carrier at 0 Hz alone. At a fractional offset x (carriers) it also reaches the carrier at
distance d from 0 Hz with about sin(πx)/(πd) of its amplitude. Where the loop runs, the front
end therefore names a zone of carriers around 0 Hz whose data cells the estimator erases
(section `Cells near 0 Hz` of the channel estimator datapath). Outside the zone the error
of a data cell lies 45 dB below the cell in the mean, at the age q of the symbol's L.

The half-width z of the zone of a symbol is formed from the age q kept with its L and from
the word of its window, as listed in the following table. In a symbol with h_j the DC is
removed by the reports (section `DC reports`_) and the gears do not run, so until the first
entry of the run has been added to A the tuner DC itself leaks from 0 Hz, and z is formed
with q = 0. After that entry z is 0 there, and at a whole number of carriers it is 0 from
the start, because the held rules of the estimator serve the held carrier.

=========== =================================================================================
Term        Definition
=========== =================================================================================
t           min(o mod 2048, 2048 - (o mod 2048)), the distance of 0 Hz from the nearest
            carrier in carriers · 2^11, 0 to 1024
f           min(1024, (13·t + 7) >> 3), a bound of 1024·sin(π·t/2048) from above within 22%
W           Entry {``bw6``, q} of the zone table below
z           max(1, (W·f + 1023) >> 10) without h_j. With h_j, (W·f + 1023) >> 10 with W at
            q = 0 while no entry of the run has been added to A, and 0 once one has. The
            flag of that entry is cleared by the datapath reset and a restart and set at the
            sample J - 1 where Δ is added
=========== =================================================================================

W is min(63, ceil(63·sqrt(S / 2^q))) with S the input samples per symbol (8,320 in the 8 MHz
mode and 11,093 in the 6 MHz mode), so W is 63 for a value taken before the gears have seen
two symbols or the preset. The factor 63 leaves about 1 dB for the gears' step gain, whose
estimate is noisier than a plain mean of the same samples. The entries are listed in the
following table.

=========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
q           0-13  14   15   16   17   18   19   20   21   22   23
=========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====
8 MHz       63    45   32   23   16   12   8    6    4    3    2
6 MHz       63    52   37   26   19   13   10   7    5    4    3
=========== ===== ==== ==== ==== ==== ==== ==== ==== ==== ==== ====

A data cell whose carrier k satisfies abs(2048·(k - k_h) + δ) < 2048·z is in the zone, with
the k_h and δ of the symbol's terms (section `Hold terms of a symbol`_), so at a whole
number of carriers z = 1 names the carrier at 0 Hz alone. The zone is sized for the mean
error of the estimate, so a draw of the data can put a cell just outside it a few dB above
that level. A pilot inside it carries the error as well, and the estimator uses it as any
other pilot, so the cells whose estimate it enters can carry part of that error.

Pilot at 0 Hz
^^^^^^^^^^^^^

A pilot near tuner 0 Hz must not be learned by the loop. The guard advances every carrier by
the same phase from one symbol to the next, seen from the tuner's 0 Hz. When that step is
close to a whole turn, a continual pilot near 0 Hz has a constant mean, and so has a
scattered pilot, present in every fourth symbol, when four steps are close to a whole turn.
No loop in the time domain can tell such a mean from tuner DC. A pilot near 0 Hz also
carries most of the tuner DC, whether its step returns or not, and a channel estimate
formed from it carries that DC into the cells around it. The front end therefore forms two
decisions for sample j. It gives the estimator the carrier (h_j) when a carrier less than
one carrier from 0 Hz lies on the scattered-pilot grid of the guard in use, and it stops the
time-domain loop (g_j) when, in addition, the step of that guard is within 1/16 turn of a
whole number. The carriers judged are the carrier at 0 Hz when the offset is a whole number
of carriers, and otherwise the two carriers on either side of it. At an offset of exactly
half a carrier both lie equally near 0 Hz with the same step, and either can carry the pilot.

The guard in use is the guard of the last framed boundary (``loop.bnd_gi128`` with
``loop.bnd_framed``). It applies from sample J of that boundary on, with J = b_e +
``NCO_LEAD`` as for a DC entry (section `DC reports`_), so the decisions of sample J are the
first to use it. Before the first framed boundary since the datapath reset or a restart,
the guard in use is ``CTRL.GI128`` when the guard is configured (``CTRL.MANUAL`` set or
``CTRL.GUARD_AUTO`` clear). When the guard is detected automatically, both guards are judged
until then. The following table gives the grid and the step that each guard selects.

=================== ============ ================ =========================================
Guard in use        Grid (Dx)    Step             Guard samples
=================== ============ ================ =========================================
GI 1/64             12           P_64             Ng = 64
GI 1/128            24           P_32             Ng = 32
=================== ============ ================ =========================================

The carrier given to the estimator is replaced by the estimator in every symbol by its
interpolation from both sides and never taken as an anchor or in a phase step of its
segment, so the channel estimate never carries the tuner DC or a pilot damaged by it. It is
reported whenever it carries the symbol's own scattered pilot (section `Held pilot` of the
channel estimator datapath), and the estimator corrects the data cell on a held
scattered-pilot carrier by the DC of its last report. While g_j holds, A keeps its value,
so D continues from the DC learned before the hold, and D moves only by the reports. While
h_j holds without g_j, the loop runs and the reports are not applied, because the pilot
turns against the DC there and the report update assumes a pilot that holds still. The
estimator still replaces the pilot and corrects its data cell by its own reports. The terms of each
symbol reach the estimator as described in section `Hold terms of a symbol`_, and δ and the
phase step return with each report.

The terms of sample j follow from the word W_j with which it advances the NCO phase, read
as a signed 24-bit value, from the window's centre carrier k_0 = ``window_start`` + 1704 and
from the guard in use. The following table gives them in the order they are formed. Shifts
are arithmetic, and mod gives the non-negative remainder.

=========== =================================================================================
Term        Definition
=========== =================================================================================
o           W_j in the 8 MHz mode, (W_j · 87381) >> 16 in the 6 MHz mode (NCO offset in
            carriers · 2^11)
e           (o - 2048 · k_0) mod 2^18
P_64, P_32  (130 · e) mod 2^18 and (129 · e) mod 2^18 (phase step per symbol in turns · 2^18)
near(P)     P < 16384 or P > 245760
r(P)        near(P), or (P mod 65536) < 4096, or (P mod 65536) > 61440
k_hi        (k_0 - (o >> 11)) mod 2^20, the carrier at or above 0 Hz
k_lo        (k_0 - ((o + 2047) >> 11)) mod 2^20, the carrier at or below 0 Hz
D_x         Dx of the guard in use, 12 while both guards are judged
h_j         k_hi mod D_x = 0 or k_lo mod D_x = 0
k_h         k_hi when k_hi mod D_x = 0, else k_lo (the held carrier)
δ_j         (o mod 2048) when k_hi mod D_x = 0, else -((-o) mod 2048) (the distance of k_h
            above 0 Hz in carriers · 2^11, 0 at a whole number of carriers)
g_j         h_j and r(P) for the step P of the guard in use. While both guards are judged,
            h_j and r(P_64), or h_j, k_h mod 24 = 0 and r(P_32)
=========== =================================================================================

At zero offset (W_j = 0) both carriers are k_0, and the loop stops in a window whose centre
carrier is a multiple of 48 at GI 1/64 (2.1% of all windows) or of 96 at GI 1/128 (1.0%). A
continual pilot whose phase returns in every symbol lies on a multiple of 64 (Ng = 64) or 128
(Ng = 32), so on the grid it lies on a multiple of 192 or 384, which these include. The
estimator is given a carrier in one window of
Dx at zero offset, and in two of Dx at an offset that is not a whole number of carriers. A
pilot on the grid whose step does not return turns by at least 1/16 turn over its period of
one or four symbols. The loop follows it by about 2^-(dc_shift + 8)·S / (2 sin(π/16)) of its
amplitude, where S is the number of input samples per symbol, which is 2.0% in the 8 MHz
mode and 2.7% in the 6 MHz mode at the reset shift of 12, and the estimator does not use it.
A continual pilot off the grid may be learned, but it carries no channel estimate, and the
loop shortens it without turning its phase. The decisions follow the word in use, so they can
start or end when a correction changes the word. The rule assumes that the word removes the
offset of the received signal.

Hold terms of a symbol
^^^^^^^^^^^^^^^^^^^^^^

The hold terms of a framed symbol σ are those of the word that advances every sample of its
window, the word in use from sample J of its own boundary to sample J - 1 of the boundary of
σ + 1 (section `Corrections in automatic mode`_). The front end sends them once per symbol on
the ``dc`` port. When the framer reports the boundary of σ + 1 as a framed symbol
(``loop.boundary`` with ``loop.bnd_framed``), the front end registers the decision of the last
sample whose hold decision is formed and gives it a clock later with a one-clock pulse on
``dc.term_valid``, as listed in the following table.

=================== ===============================================================
Field               Value
=================== ===============================================================
``term_seq``        σ = ``loop.bnd_seq`` - 1, modulo 2^16
``term_held``       h_j
``term_carrier``    k_h
``term_distance``   δ_j
``term_turn_64``    P_64
``term_turn_32``    P_32
``term_zone``       z (6 bits), from the q kept at sample J of σ's own boundary and the
                    word of the decided sample
=================== ===============================================================

The fields carry these values whether or not h_j is set. The estimator reads the steps only
when h_j is set, and k_h and δ when h_j is set or z is not 0. The first symbol of a run has
no own boundary reported, so its z is formed with q = 0. The decided sample lies between b_e + 4 and J - 2 of that
boundary, because output e is reported 11 clocks after it is formed and input J - 1 is
accepted no earlier than 38 clocks after it. The word changes only at sample J of a
boundary, a restart or a write of ``man_nco``, so in automatic mode the terms are exactly
those of σ's window. The first symbol of a run gets its terms at the first framed
boundary, with the word in use before the fractional offset applies. A restart drops the
symbol framed before its action point, so every symbol of the old run that reaches the
estimator has had its next boundary reported. A symbol whose next boundary is never
reported, because the input ends, gets no terms. The live decision of the last formed
sample stays on ``dc.held`` and ``dc.held_carrier`` for the tracking loop (section
Pilot store of the tracking loop datapath).

DC reports
^^^^^^^^^^

In every data symbol in which the held carrier carries the symbol's own scattered pilot,
the estimator reports the pilot's sequence entry T as formed, the interpolation V that
replaces it, the symbol's sequence number σ and the held terms of the symbol on the ``dc``
port (section `Held pilot` of the channel estimator datapath). T and V share the symbol's
rotation, scale and block exponent, so r = T - V is the part of T that the neighbours do not
explain, the DC at that carrier.

A time-domain constant reaches the held carrier with a gain F·k, where F is unknown and k
depends only on the distance of the held carrier from 0 Hz. The pilot reaches it as V = F·A,
with A its value at the input, and it is contained in M with a share μ that depends on its
distance from 0 Hz, on its phase step per symbol, on its class and on the number of symbols
between the report and the point where the step is applied. With the DC error x = d - D and
w = k·μ, each report gives the ratio s = r / V = x / Ã with Ã = A / k, and M - D = Ã·(s + w)
plus the noise of M. The error is therefore x = Ã·s. A is the pilot's value in the symbol
of the report, and it advances by the pilot's step P per symbol against the DC, so Ã of
report σ' is that of report σ turned by P·(σ' - σ). While the channel holds still, that is
the only change, so the front end keeps a least-squares estimate of Ã over the reports,
turned into the symbol of each new report, in which each report weighs with abs(s + w)².
Where the step returns, the turn is small. A single report gives Ã = (M - D) / (s + w) and
removes the whole error once M has settled. Later reports refine Ã, so the noise of M does
not limit the result even where μ is small, as for a scattered pilot, whose share of M is
about 0.10 in the 8 MHz mode.

The factor w is taken from two tables generated by ``scripts/gen_fe_dc_gain.py``: W by
the distance of the held carrier (``cpd_fe_dc_offset_rom.sv``) and G by the pilot's phase
step (``cpd_fe_dc_turn_rom.sv``), with w = W·G. G is the share μ of a pilot at 0 Hz, and W is
k·μ at the held carrier's distance relative to its value at 0 Hz, both for a continual
pilot whose phase returns. The generator sums the weights of M over the samples before
the apply point J - 1, with (4096 + 64)·r_s input samples per symbol, r_s = 2 in the 8 MHz
mode and 8/3 in the 6 MHz mode, and J = 16 + L·(4096 + 64)·r_s from the first guard sample
of symbol σ. A continual pilot steps by θ = v/128 turn in every symbol, and a scattered
pilot, present in every fourth symbol, steps by θ = v/128 turn in every four. Values are
Q1.14, each part rounded to the nearest value. The tables hold the mode, the lead and the
class, so a continual pilot whose phase returns only every fourth symbol, whose share of M
is at most 0.44, needs no special case. W and G do not depend on the guard within 1%, and
the tables take Ng = 64 for both.

The front end keeps Ã (24 bits per part, 2^-8 front-end LSB), its weight N (Q.16) and the
sequence number σ_e of the report whose symbol Ã refers to, Ã and N 0 after the datapath
reset and a restart. A report is turned into a ratio entry as soon as it arrives, from the
terms in the following table, after Ã has been turned into the report's symbol and σ_e set
to its σ. rnd_14(x) is (x + 2^13) >> 14,
rnd_16(x) is (x + 2^15) >> 16, div(n, m) is sgn(n)·min(2^19 - 1, floor(abs(n)·2^16 / m)),
and the complex products are formed part by part.

=========== =================================================================================
Term        Definition
=========== =================================================================================
θ           (P·((σ - σ_e) mod 2^16)) mod 2^18 with P = ``dc.report_turn``, the turn of Ã
            since σ_e in turns · 2^18
q, t        θ >> 16 and (θ >> 8) mod 256
(c, s_θ)    (T[255 - t], T[t]), (-T[t], T[255 - t]), (-T[255 - t], -T[t]) or
            (T[t], -T[255 - t]) for q = 0 to 3, with T the sine table of the NCO (section
            `NCO and mixer`_), units of 2^-16
Ã'          (sat_24(rnd_16(c·Ã_I - s_θ·Ã_Q)), sat_24(rnd_16(s_θ·Ã_I + c·Ã_Q))), which
            replaces Ã
u           (abs(δ) + 16) >> 5, 0 to 64, with δ = ``dc.report_distance``
W           Entry {``bw6``, u} of the offset table, with W_Q negated when δ < 0
P'          P = ``dc.report_turn`` for a continual pilot (``dc.report_continual``), else
            (4·P) mod 2^18
v           ((P' + 1024) >> 11) mod 128
G           Entry {``bw6``, ``est_2d``, ``dc.report_continual``, v} of the turn table
w           (rnd_14(W_I G_I - W_Q G_Q), rnd_14(W_I G_Q + W_Q G_I)), Q1.14
r           (T_I - V_I, T_Q - V_Q), 19 bits each
p_V         V_I² + V_Q²
s           (div(r_I V_I + r_Q V_Q, p_V), div(r_Q V_I - r_I V_Q, p_V)), that is r / V, Q.16
c           (s_I + 4·w_I, s_Q + 4·w_Q), that is s + w, Q.16
e           (c_I² + c_Q²) >> 16
N_n         N - (N >> 2) + e, the new weight (forgetting factor 3/4)
a           floor((N - (N >> 2))·2^16 / N_n), Q.16
b           (div(c_I, N_n), -div(c_Q, N_n)), that is conj(c) / N_n, Q.16
K1          (sat_20(rnd_16(s_I b_I - s_Q b_Q)), sat_20(rnd_16(s_I b_Q + s_Q b_I))), Q.16
H           (rnd_16(a·Ã'_I), rnd_16(a·Ã'_Q)), 2^-8 front-end LSB
K0          (sat_24(rnd_16(H_I s_I - H_Q s_Q)), sat_24(rnd_16(H_I s_Q + H_Q s_I))), 2^-8 LSB
=========== =================================================================================

A report is dropped when p_V < 2^22 (abs(V) below 2048, about 18 dB under a pilot at the
usual cell level), because a notch of the channel at the pilot leaves no reliable ratio,
and when N_n = 0. Every report that the ratio unit takes turns Ã and sets σ_e, also one
whose entry is dropped in this way or later. The entry holds K0, K1, H, b and N_n. It is
formed by one serial multiplier and a serial divider within 800 clocks, and the front end
holds up to two entries with their σ. A report that arrives while the ratio unit is busy is dropped.

The entry of σ is applied at the boundary of the symbol with sequence number σ + L (mod
2^16), with the lead L = 4 in frequency-only mode and L = 8 in two-dimensional mode
(``cfg.est_2d``). When the framer reports that boundary as a framed symbol
(``loop.bnd_framed``) on ``loop.bnd_seq`` with elementary index e on ``loop.bnd_index``, the
front end takes J = b_e + ``NCO_LEAD`` as for a late correction (section `Corrections in
automatic mode`_), and at sample j = J - 1, for each part,

.. math::

   d = (M_j >> 24) - D_j \qquad
   \Delta_I = K0_I + ((d_I K1_I - d_Q K1_Q) >> 8) \qquad
   \Delta_Q = K0_Q + ((d_I K1_Q + d_Q K1_I) >> 8)

where d is 17 bits and >> rounds towards minus infinity. Δ is in units of 2^-8 front-end
LSB and is added to A as above when g_j holds and neither ``dc_override`` nor ``dc_freeze``
is set. Otherwise the entry is dropped. Sample J is the first to use the new D, so the FFT
window of symbol σ + L sees it in full. When Δ is added, the estimate takes the report's
own M - D, Ã ← sat_24(H + (d·b >> 8)) part by part as a complex product, N ← N_n and
σ_e ← σ of the entry, before the next report is formed. With Ã = N = 0 the first entry is K0 = 0 and
K1 = s / (s + w) = r / (r + w·V).

In frequency-only mode the estimator sends the report of σ within about two symbols of its
boundary, so the next report of the pilot, from σ + 4, already measures the new D. In
two-dimensional mode the estimator emits a symbol three data symbols after it arrives, so
the report of σ + 4 still measures the D that the entry of σ corrects at σ + 8. An entry that
becomes due at its boundary is therefore dropped when (σ - σ_a) mod 2^16 >= 2^15, where σ_a
is the sequence number of the boundary of the last entry of the run that became due and was
not dropped in this way, whether or not its step was then used at sample J - 1. In
two-dimensional mode every second report is then applied. An entry whose boundary has
already been reported when it is formed is dropped, and so is an entry formed while two
entries wait. In two-dimensional mode the report of σ comes after the boundary that
follows the data symbol whose arrival emits σ, and before the boundary after that. When
that data symbol has a sequence number of σ + 7 or more, which happens when four or more
preamble symbols follow σ, the entry is formed after its boundary and is dropped. The bound
checker ``cpd_fe_dc_chk`` asserts that no report, entry or apply point is lost in any other
way, and that no second step is taken before the estimate of the first has been updated.

A restart clears the waiting entries, the entry being formed, Ã, N and σ_a. Reports of
symbols of the old run can still arrive after it, so a report is taken only when its σ lies
in the range of the symbols framed in the current run, that is when (σ - σ_f + 1) mod 2^16 is
at most (σ_l - σ_f + 1) mod 2^16, with σ_f the first and σ_l the last framed boundary since
the datapath reset or the restart. The range starts one symbol before σ_f, because the
boundary of the first symbol of a run comes before the framing and is not reported. Every
other report is dropped, and so is every report before the first framed boundary.

With a tuner DC of up to 8 input LSB per part, the first report comes from one of data
symbols 0 to 3 and is applied four (frequency-only) or eight (two-dimensional) symbols
later, when M has settled to within about 13% (frequency-only) or 2% of its final value. At
the end of a case of at least 28 data symbols ``FE_DC_STAT`` then lies within 2 front-end
LSB per part of 8 times the tuner DC, in both modes and at any offset. Until the first entry
applies, the DC lies on the held carrier, whose pilot is replaced and whose data cell is
corrected or erased. At an offset that is not a whole number of carriers it also leaks to
the other carriers, which can hold a data symbol below 45 dB up to data symbol 7 in
frequency-only mode and data symbol 11 in two-dimensional mode. These bounds hold in a window
where the loop stops (g_j).

Where the loop runs without h_j, the gears remove the tuner DC from the second symbol after
the first framed boundary on, to within the error of the estimate given in section `Zone near
0 Hz`_, and the estimator erases the data cells of the zone. ``FE_DC_STAT`` then shows the
tuner DC with that error, about 9 front-end LSB per part RMS after 28 data symbols at a
complex input RMS of 512 LSB, so the 2 LSB bound above is not met there. Where a carrier is
given to the estimator without g_j, the loop runs at the gain 2^-(``dc_shift`` + 8), its
pilot is replaced and its data cell corrected by the estimator's reports, and at an offset
that is not a whole number of carriers the DC leaks to the other carriers at that loop's
time constant.

``FE_DC_STAT`` shows the D in use, which is L outside an override and changes only at
sample J of a framed boundary. It follows the tuner DC also in a held window. FE_DC is only the
preset of A and M and the override value.

IQ imbalance correction
~~~~~~~~~~~~~~~~~~~~~~~

I passes unchanged. Q is scaled by 1 + G and loses P times I, where G and P are Q1.15
values:

.. math::

   c_I = a_I \qquad
   c_Q = \mathrm{sat}_{16}\left(\mathrm{round}_{15}\left(a_Q (2^{15} + G) - a_I P\right)\right)

G and P come from 39-bit accumulators (16 integer and 23 fraction bits), which hold
``iq_gain_value`` and ``iq_phase_value`` in every clock after one with ``iq_override`` set.
The loops drive the power difference and the correlation of the corrected output to zero:

.. math::

   e_G = c_I^2 - c_Q^2, \qquad e_P = c_I c_Q

.. math::

   G_{acc} \leftarrow \mathrm{sat}_{39}\left(G_{acc} + (e_G >> \texttt{iq\_shift})\right), \qquad
   P_{acc} \leftarrow \mathrm{sat}_{39}\left(P_{acc} + (e_P >> \texttt{iq\_shift})\right)

with G = G_acc >> 23 and P = P_acc >> 23. The update of sample j is used from sample j + 1.
Freeze, override and the reset load follow the DC rules with ``iq_gain_value`` · 2^23 and
``iq_phase_value`` · 2^23. The loop gain is 2^-(iq_shift + 8) times the signal power in Q1.15
units, so it scales with the input level. For a tuner that delivers
Q = g(Q0 cos φ - I0 sin φ), the loops settle at G = 1/(g cos φ) - 1 and P = -tan φ.

NCO and mixer
~~~~~~~~~~~~~

The phase accumulator θ holds 24 bits and starts at 0. Each accepted sample is rotated by
θ_j, after which θ_(j+1) = (θ_j + W_j) mod 2^24, where W_j is the word in use for sample j.
The phase itself never jumps when the word changes.

In manual mode (``cfg.manual`` set) the word register is loaded with ``cfg.man_nco`` while
``loops_open`` is set, or ``loop.nco_word`` otherwise, during the datapath reset and at the
clock edge that ends a ``loop.boundary`` pulse. A sample accepted in the clock of the pulse or
later advances the phase with the new word. In automatic mode the word is 0 after the reset
and changes only at the input sample that a correction names (section `Corrections in
automatic mode`_).

Sine and cosine are built from the upper 18 bits ψ = θ >> 6: quadrant q = ψ[17:16],
table address a = ψ[15:8] and fine phase d = ψ[7:0] - 128. With the quarter-wave table T
and the constant K = 51472 (π · 2^14, rounded):

.. math::

   S = T[a], \quad C = T[255 - a], \quad \delta = d K

.. math::

   s = S + \mathrm{round}_{31}(\delta C), \qquad c = C - \mathrm{round}_{31}(\delta S)

The pair (cos, sin) of the full phase is (c, s), (-s, c), (-c, -s) or (s, -c) for q = 0 to 3,
in units of 2^-16. The mixer multiplies by exp(-jθ), so a positive word shifts the spectrum
down by W / 2^24 cycles per input sample:

.. math::

   m_I = \mathrm{sat}_{16}(\mathrm{round}_{16}(c_I \cos + c_Q \sin)), \qquad
   m_Q = \mathrm{sat}_{16}(\mathrm{round}_{16}(c_Q \cos - c_I \sin))

The table holds T[a] = min(65535, R(2^16 sin((a + 1/2) π / 512))) for a = 0 to 255, where R
rounds to nearest. It is generated by ``scripts/gen_fe_sine.py``. The phase truncation, the
dropped second-order term (at most 4.7 · 10^-6) and the table rounding keep the spurs more
than 90 dB below the carrier.

Farrow resampler
~~~~~~~~~~~~~~~~

The resampler sees the mixer outputs m_j as its input x[j], with x[j] = 0 for j < 0. Output n
is the value of the band-limited input at position

.. math::

   p_0 = 0, \qquad p_{n+1} = p_n + S_n

in input samples, with 28 fraction bits. There is no further delay: output n estimates the
input at exactly p_n. The step S is unsigned with ``STEP_FRAC`` = 28 fraction bits. Output n
is formed when sample b_n + 4 arrives, with b_n = floor(p_n), and S_n is the step in use at
that moment. Because every output advances the position by one step, the stream has no gap or
repeat when the step crosses a whole sample, and at most one output is formed per input
sample.

In manual mode the step register is loaded during the datapath reset and at the clock edge
that ends a ``loop.boundary`` pulse, with ``cfg.man_step`` while ``loops_open`` is set and
with N + ``loop.step_corr`` otherwise. N is 2^29 (2.0) in the 8 MHz mode and 715827883 (8/3,
rounded) in the 6 MHz mode. A new step applies to outputs formed by samples accepted 5 clocks
before the pulse or later. In automatic mode S is N after the reset and changes only at the
output that a correction names. Every step is limited to 2^28 (1.0) below and 2^32 - 1
above.

With the fraction φ_n = p_n - b_n taken to 16 bits, the offset t = floor(φ_n · 2^16) - 2^15
represents μ' = t / 2^16 in [-1/2, 1/2). The eight taps x[b_n - 3] to x[b_n + 4] are folded
into pairs for k = 1 to 4:

.. math::

   z^+_k = x[b_n + k] + x[b_n + 1 - k], \qquad z^-_k = x[b_n + k] - x[b_n + 1 - k]

Branch m (m = 0 to 3) uses the sums for even m and the differences for odd m:

.. math::

   v_m = \mathrm{round}_{12}\left(\sum_{k=1}^{4} B_{m,k}\, z^{\pm}_k\right)

with the 18-bit coefficients B of the generated table (16 fraction bits), so v_m keeps 4
fraction bits. The powers of μ' are w_0 = 2^16, w_1 = t, w_2 = round_16(t²) and
w_3 = round_16(w_2 t), and the interpolated sample is

.. math::

   y_n = \mathrm{round}_{16}\left(\sum_{m=0}^{3} v_m w_m\right)

with 4 fraction bits, for I and Q alike.

Branch filters
~~~~~~~~~~~~~~

The impulse response h(t) spans 8 input samples and is a cubic in each unit interval. Tap k
weighs x[b + k] by the polynomial sum over m of B_(m,k) μ'^m and x[b + 1 - k] by the same
polynomial in -μ', so h is even and the interpolator has no phase error. The coefficients are
designed by ``scripts/gen_farrow.py`` for the band up to ±0.2197 cycles per input sample. This is
the span edge of 1800 of 4096 carriers at the elementary rate, halved because the input
rate is twice the elementary rate in the 8 MHz mode (the 6 MHz mode needs only 0.1648). The
design minimizes the squared error of the interpolated complex exponential over a grid of
frequencies and of μ' in [-1/2, 1/2], with five Lawson reweighting passes that lower the
peak. The coefficients are then rounded to 16 fraction bits.

The error of the quantized coefficients is given in the following table, relative to the
signal, as the generator evaluates it on a dense grid.

=========================================== ============ ============
Figure                                      8 MHz span   6 MHz span
=========================================== ============ ============
Mean over frequency and μ'                  -66.8 dB     -67.4 dB
Mean over μ' at the worst frequency         -61.8 dB     -64.2 dB
Peak over frequency and μ'                  -58.6 dB     -62.1 dB
=========================================== ============ ============

AGC
~~~

The gain g is an unsigned Q4.12 value taken from a 32-bit accumulator (g = A_agc >> 16), which
holds ``agc_gain_value`` in every clock after one with ``agc_override`` set. The output is

.. math::

   o = \mathrm{sat}_{16}(\mathrm{round}_{16}(y\, g))

for I and Q, which makes o equal to the front-end word when g = 1.0. When either part
saturates, ``fe_events[EV_CLIP]`` pulses together with ``out.valid``. The loop compares the
output power with the square of ``agc_target`` (T) and normalizes the difference by
2^h with h = 2 floor(log2 T) (h = 0 for T = 0):

.. math::

   e = \mathrm{sat}_{16}\left(\left((T^2 - o_I^2 - o_Q^2) \cdot 2^{12}\right) >> h\right)

.. math::

   A_{agc} \leftarrow \min\left(2^{32} - 1,\ \max\left(2^{16},\ A_{agc} + ((g\, e) >> s_n)\right)\right)

.. math::

   s_n = \begin{cases} \min(\texttt{agc\_shift},\ 4 + 2 \lfloor (n - n_g) / 1024 \rfloor)
                        & n_g \le n < n_g + 4096 \\
                        \texttt{agc\_shift} & \text{otherwise} \end{cases}

The update of output n is used from output n + 1. The gain therefore never falls below 2^-12,
and the relative gain step is about 2^-(s_n + 4) times the relative power error, within a
factor of four set by h. Output n is counted from the datapath reset or the last restart.
The four gears of 1024 outputs, with shifts of 4, 6, 8 and 10, start at output n_g, which
is set as follows.

* In automatic mode n_g = 0 in every run, from the datapath reset and from a restart.
* In manual mode the first block of 1024 outputs runs at ``agc_shift``. When that block ends
  outside the settled band of ``agc_settled`` (below), and neither ``agc_freeze`` nor
  ``agc_override`` is set at its last update, n_g = 1024, so the gears end at output 5120.
  Otherwise no gear runs in the datapath run.

The first gear brings the gain within about 0.5 dB of its final value in 1,024 outputs for
an input from 18 dB below to 6 dB above the level at which the preset gain meets the target.
The later gears reduce the gain jitter of the first, and the gain error left after the
fourth gear is about 0.1 dB RMS. In automatic mode nothing is drained before the first
period tick, so a gear never acts on an emitted symbol. In manual mode the first symbol is
framed from the start, and the gears would modulate the symbols framed while they run.
The acquisition unit therefore drops every symbol whose useful part starts before output
5120 of a run with gears (interface section Release and drop). The status flag ``agc_geared`` is set
at the last update of the first block when the gears start there, and it holds until the
datapath reset. It reads 0 in automatic mode and while the datapath is in reset, and software
sees it as ``FE_AGC_STAT.AGC_GEARED``. A manual run whose
preset gain meets the target within about ±1 dB changes its gain only at ``agc_shift``.
The accumulator is loaded with ``agc_gain_value`` · 2^16 during the datapath reset, at a
restart and in every clock with ``agc_override`` set, and held while ``agc_freeze`` is set.

The range covered at the register reset values (gain 1.0, target 4096, shift 12) is a
complex input RMS of 64 to 1024 input LSBs in both modes. In automatic mode the AGC state
ends at the first period tick, and in manual mode the first drained symbol is the first
whose useful part starts at or after output 5120 (symbol 2 when ``MAN_TIMING`` is below 960
with the guard 1/64 or below 992 with the guard 1/128).

``agc_settled`` is decided on blocks of 1024 outputs counted from the reset or restart. At
the end of a block the mean power M (the sum of o_I² + o_Q² over the block, shifted right by 10) is
compared with T², and the flag is set when T² - (T² >> 2) <= M <= T² + (T² >> 2), which is
about ±1 dB. It holds its value until the next block ends.

Corrections in automatic mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Outside manual mode the word and the step change only at points defined in samples. The
tracking loop posts a correction as a one-clock pulse on ``loop.apply_valid`` with
``loop.apply_index`` (an elementary-sample index e, 32 bits, modulo 2^32), ``loop.nco_word``
and ``loop.step_corr``. The front end holds one waiting correction, and a newer post replaces
it. When output e is formed, the correction is applied as follows.

* The step is S_n = N + ``step_corr``, limited as above, for every n >= e, so p_(e+1) is the
  first position reached with the new step.
* The position steps once by ``loop.step_jump`` (signed, input samples with 28 fraction
  bits): p_(e+1) = p_e + S', where S' is S_e + ``step_jump`` limited as every step. The
  outputs after it advance by S_e again. A post that names an output already formed must
  carry a ``step_jump`` of 0.
* The word is W_j = ``nco_word`` for every input sample j >= J with J = b_e + ``NCO_LEAD``,
  where b_e = floor(p_e) is the base of output e and ``NCO_LEAD`` is 16. Sample J is still
  rotated with the old phase, and sample J + 1 is the first whose phase contains the new
  word.

The loop names the first guard sample of a framed symbol. The new word then reaches the
elementary stream about eight samples into the guard (six in the 6 MHz mode), and the
useful part, which starts at least 32 samples after the boundary, sees it in full. A post
must arrive at least 2 clocks before output e is formed.

A post may also name an output that was formed at most 16 outputs earlier. It then changes
only the word, from J = b_e + ``NCO_LEAD`` as above, and it must carry the step in use. The
front end keeps the base of its last 16 outputs for this. Output e leaves the front end 10
clocks after it is formed and the framer reports it one clock later, and input J - 1 is
accepted no earlier than 38 clocks after output e is formed, so a post made within 23 clocks
of the report is in time. The loop uses such a post for the fractional offset at the first
boundary. Bound assertions check that no post names an output more than 16 outputs back,
that a late post keeps the step, that no word or restart is handed to the input side after
its sample J - 1 was accepted and that no waiting correction misses its output.

The front end does not report the word and step in use. The loop status shows the values of
the last correction whose boundary has been reported (section `Tracking loop datapath`_).

Restart
~~~~~~~

The sequencer restarts the chain at an action point, an elementary sample e_r, with a
one-clock pulse on ``loop.restart_req`` and e_r on ``loop.restart_index``. The request may
name an output still to come or one formed at most 16 outputs earlier, as for a correction.
The restart sample is J_r = b_(e_r) + ``NCO_LEAD``. No output after e_r leaves the front end
once the request is taken, which holds for every later output when the request comes at most
2 clocks after the framer reports e_r. Every state of the DC, IQ, NCO, resampler and AGC stages, the
output count and any waiting correction are reset as by the datapath reset in the clock after
input sample J_r - 1 is accepted, so input sample J_r becomes sample 0 of the new run.
``loop.restart`` pulses in that clock, and the time synchronizer and the tracking loop restart
on it. The first elementary sample they see after the pulse is output 0 of the new run.

The input-rate check is not restarted, because it guards the port. Input sample indices j
in this section are counted from 0 at sample J_r after a restart. A model therefore runs a
fresh receiver on the input samples from J_r on. The restart request has no effect in
manual mode.

Status and events
~~~~~~~~~~~~~~~~~

The status record is listed in the following table. Every field shows the value in use.
For D, G and P this is the value that the next accepted sample will use, and for each value
it is the register value while the matching override is set.

=============== ============ ================================================
Field           Format       Value
=============== ============ ================================================
``dc_i``        signed 16    D of the I path, front-end LSBs
``dc_q``        signed 16    D of the Q path, front-end LSBs
``iq_gain``     Q1.15        G
``iq_phase``    Q1.15        P, in radians
``agc_gain``    Q4.12        g
``agc_settled`` flag         Last block within ±1 dB of the target power
``agc_geared``  flag         Manual mode, gears started at output 1024
=============== ============ ================================================

Only ``EV_INPUT_RATE`` and ``EV_CLIP`` are driven, each as a single-clock pulse per
event. Configuration changes of the freeze, override, shift and value fields take effect
from the next sample that reaches the block. The IQ stage and the AGC take an override or
a preset value through their accumulators, and the AGC registers ``agc_target``, so these
changes reach them a clock later.

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

Accepted samples are at least four clocks apart, and every loop closes within four clocks,
so each update is in place for the next sample. The following table gives the clock in which
each step of an accepted sample is registered, counted from the accepting clock edge.

============================= ========= ================================================
Step                          Clock     Multipliers
============================= ========= ================================================
Rate check                    0         none
DC removal, error e and L     1         none
DC report difference d        1         none
DC mean error                 1         none
DC mean update                2         none
DC hold offset o              1         constant 87381 only
DC hold e, P, k_hi and k_lo   2         constants 130 and 129 only
DC zone reach f               2         constant 13 only
DC gear s and age q           2         none
DC loop term at the last gear 2         none
DC loop term at s             3         none
DC hold decision, W·f, 63·f   3         1 (6 x 11), constant 63
DC report products            2         4 (17 x 20)
DC report step Δ              3         none
DC loop update, hold and c    4         none
NCO S, δ and q                -3        constant K only
NCO C and δ·S                 -2        1 (24 x 17)
NCO δ·C                       -1        the 1 of δ·S
NCO fold                      2         none
IQ correction products        2         2 (17 x 17, 16 x 16)
IQ correction                 3         none
Mixer products of c_I         3         2 (16 x 18), shared below
IQ loop products              4         3 (16 x 16)
Mixer products of c_Q         4         the 2 of c_I
IQ loop update                5         none
Mixer output                  5         none
Resampler input and position  6         none
w_2                           7         1 (18 x 16), shared with w_3
Branch taps and operands      7 to 10   none
w_3                           8         the 1 of w_2
Branches 0 to 3               8 to 11   8 (17 x 18), time-shared over the branches
Branch sums v_m               9 to 12   none
Weights w_m                   9 to 12   none
Terms v_m w_m                 10 to 13  2 (22 x 18), time-shared over the branches
Interpolated sample y         14        none
AGC gain and limit            15        2 (22 x 17), shared below
Output, AGC power             16        the 2 of the gain
Clip decision                 16        none
AGC power error and loop step 17        1 (16 x 17)
AGC loop update               18        none
============================= ========= ================================================

The NCO terms of a sample are prepared in the three clocks after the previous sample's
phase step, from one table and one multiplier. Their rows give the latest clocks, reached
when samples are exactly four clocks apart. After a reset they hold the terms of phase 0. Because samples are at least four
clocks apart, the mixer forms the products of c_I a clock before those of c_Q on two
multipliers, which take both parts from one register of the IQ stage, and the AGC serves its gain and power products from two multipliers.
Bound assertions check that no two of these steps fall in one clock. The delay line of the
resampler holds still while the four branch operands are loaded, so the pair sums and
differences are formed from the line as each operand is loaded.

One shifter per part forms the DC loop term of a sample at the last gear and then at s_j,
and the update takes the one that h_j selects. W is read from the zone table into a register in every
clock, so it follows q from the clock after the latch, and z is formed from the registered
products W·f and 63·f (the W of q = 0), h_j and the entry flag when the terms of a symbol
are registered.

An output sample leaves 16 clocks after the edge that accepts the sample b_n + 4, with
``out.valid`` high for one clock, so output strobes are at least four clocks apart. The eight
branch multipliers serve one branch per clock, and the next output can start its branches
four clocks after the last one began, which is the shortest spacing of input samples.

Tests
~~~~~

The unit tests in ``dv/fe`` drive the testbench ``tb_cpd_fe`` and check its output with
``dv/fe/fe_check.py``. Every test except ``fe_freeze`` runs the bit-true model
``dv/fe/fe_model.py``, written from this section, on the logged strobes and requires every
output sample, the status record and the event counts to match. Where the test frames
symbols, the sequence number, held flag and zone of every hold term must match as well. The
``fe_hold_terms`` tests drive ``tb_cpd_fe_terms`` instead, and ``dv/fe/fe_terms_check.py``
requires every term pulse to match the tables of this section and the reference model. The
tests and their figures are listed in the following table.

========================== ====================================================================
Test                       Stimulus and figure
========================== ====================================================================
``fe_bitexact_nominal``    Noise with DC and imbalance, all loops on, word 0, step 2.0
``fe_bitexact_8m``         Same with a word, a step 100 ppm above 2.0 and irregular strobes
``fe_bitexact_6m_closed``  6 MHz mode, words and step from the loop interface
``fe_bitexact_random_1``   Every configuration field at random, strong input, strobe spacing
                           of 1 to 6 clocks (also ``_2`` to ``_4`` with other seeds). The
                           centre carrier is a multiple of 64, of 48 or any carrier
``fe_reset_mid``           Datapath reset in mid-traffic, a strobe in the first clock after
``fe_rate``                Strobe spacing of 1 to 6 clocks, dropped count and events
``fe_farrow_8m``           Tones across the span with the edge tones, step 2.0001.
                           ``fe_farrow_error_db`` is the error power against the exact tones
                           at p_n, after the interpolated input rounding is removed
``fe_farrow_6m``           Same for the 6 MHz mode
``fe_slip_fast``           Step 100 ppm above 2.0, output count against the closed form,
                           ``fe_slip_max_error_db`` against a tone at n · S
``fe_slip_slow``           Same with the step 100 ppm below 2.0
``fe_nco_spur``            Constant input, ``fe_nco_spur_dbc`` from a windowed 32768-point FFT
``fe_boundary_open``       Word and step changes at pulses 0 to 3 clocks after a strobe
``fe_boundary_closed``     Same with the loop interface
``fe_dc_iq``               Known DC, gain 1.05 and 3 degrees, loop values against the closed
                           form above
``fe_dc_hold_cp``          DC (60, -35) on the input, ``dc_shift`` 1, centre carrier 6912
                           (CP 96 of the third block, a multiple of 64). D must stay at the
                           preset (40, -24), since the testbench sends no DC report
``fe_dc_hold_sp``          Same with centre carrier 6960, a multiple of 48
``fe_dc_hold_offset``      Centre carrier 6962 and a word of 4116, 2.01 carriers, which puts
                           carrier 6960 near 0 Hz. D must stay at the preset
``fe_dc_hold_offset_6m``   Same in the 6 MHz mode with a word of 3072
``fe_dc_run_offset``       Centre carrier 6960 and a word of 4096, which puts carrier 6958 at
                           0 Hz. The loop must run
``fe_dc_hold_half``        Centre carrier 101568 and a word of 1024, half a carrier, which
                           puts k_hi = 101568 and k_lo = 101567 either side of 0 Hz. D must
                           stay at the preset
``fe_dc_hold_half_neg``    Centre carrier 102335 and a word of -1024, which puts k_hi = 102336
                           half a carrier above 0 Hz. D must stay at the preset
``fe_dc_report``           Centre carrier 6912, DC (60, -35) and a returning pilot (24, 10) on
                           the input, a framed boundary every 4160 outputs and a report of the
                           held pilot for every fourth symbol, formed from the DC error in use
                           with a pilot gain of 60·(1 + j/2). A first report before any framed
                           boundary must be dropped. ``FE_DC_STAT`` must end within 2 front-end
                           LSB of (480, -280)
``fe_dc_report_2d``        Same in two-dimensional mode, where every second ratio is stale
``fe_dc_report_half``      Centre carrier 101568 and a word of 1024, half a carrier, bit-exact
                           only
``fe_dc_tables``           Every index of the two DC gain tables, read from the RTL, must equal
                           the value that ``scripts/gen_fe_dc_gain.py`` computes
``fe_dc_gear_late``        Centre carrier 6918, DC (60, -35), preset (40, -24), ``dc_shift`` 12
                           and the first framed boundary after 5,000 outputs. The D taken there
                           must lie within 16 front-end LSB of the preset, and the D of five
                           framer periods later within 100 of (480, -280)
``fe_dc_gear_held``        Centre carrier 6960 at GI 1/128, where the carrier at 0 Hz is given
                           to the estimator and the loop runs. D must stay within 24 front-end
                           LSB of the preset for 16,000 samples, and 8,000 samples after a word
                           of 4096 moves 0 Hz off the grid it must lie within 100 of (480, -280)
``fe_hold_terms``          Automatic mode, a framed boundary every 4160 outputs, a word drawn
                           from a list of ten for every symbol and a restart after 12 symbols.
                           The age q follows from the samples of the windows without h. Also
                           ``_half`` (centre carrier 101568), ``_6m``, ``_gi128`` and
                           ``_geared`` (``dc_shift`` 0)
``fe_hold_terms_zone``     Centre carrier 6918 and the words of the list in turn, which give z
                           at whole, quarter and half carriers and 0 in held symbols. Also
                           ``_6m`` at centre carrier 6920
``fe_hold_terms_age``      Same at ``dc_shift`` 4, where q stops at 13
``fe_hold_terms_freeze``   Same at ``dc_shift`` 12 with ``dc_freeze``, where q stays 0
``fe_hold_terms_override`` Same with ``dc_override``, where q is 21 from the first latch
``fe_agc``                 Output power against the target after settling
``fe_agc_gear_m18``        Register reset values in automatic mode, noise at a complex input
                           RMS of 64 LSBs (18 dB below the level of the target). The block of
                           outputs 2048 to 3071 and every later block must be settled
``fe_agc_gear_m6``         Same at 256 LSBs (6 dB below)
``fe_agc_gear_p6``         Same at 1024 LSBs (6 dB above)
``fe_agc_gear_manual_m18`` The three gear tests in manual mode, where the gears start at
``fe_agc_gear_manual_m6``  output 1024, bit-exact with the model
``fe_agc_gear_manual_p6``
``fe_agc_manual_near``     Manual mode at 560 LSBs, inside the settled band, so no gear runs
``fe_agc_clip``            Gain 4.9 in override, clip events against the model
``fe_override``            Override values in the status and in the output
``fe_freeze``              Frozen estimates stay fixed while the stimulus changes
``fe_auto_8m``             Automatic mode. About 60 corrections posted 30 to 330 outputs
                           ahead with random words, steps and, in two of three, position
                           steps from -1 to +2 input samples, and about 20 late word-only
                           posts for the output just formed. Every output against the model
``fe_auto_6m``             Same in the 6 MHz mode
``fe_auto_restart``        Same with a restart that names the output just formed, and
                           corrections in both runs
``fe_auto_restart_6m``     Same in the 6 MHz mode
========================== ====================================================================

In the ``fe_auto`` tests the model of this section applies each correction at the output it
names and each restart at its input sample, and all four tests matched every output (19,992
to 19,998 outputs at 8 MHz, 14,994 to 14,999 at 6 MHz). The bound assertions on posts,
hand-over and restarts held in every test.
