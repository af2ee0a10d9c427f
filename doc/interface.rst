.. ============================================================================
.. interface.rst : Sekondi-TIADC interface specification
.. ============================================================================

=====================================
Sekondi-TIADC interface specification
=====================================

1 Design
========

Sekondi-TIADC is the background calibration subsystem of a time-interleaved SAR ADC built from M sub-ADCs of N bits.
It receives one word per sub-ADC and clock on a lane interface, corrects offset, gain and time skew of every sub-ADC,
and delivers M corrected samples per clock on an AXI4-Stream master. The skew, offset and gain estimates are updated in
closed loop once per calibration window. Configuration, status and coefficient access use an APB4 slave. Everything
runs on one clock, ``clk_i``, whose frequency equals the conversion rate of one sub-ADC (533 MHz in the reference
flow), so the aggregate sample rate is M times the clock.

The skew estimator and the two-stage Taylor correction follow "A High-Precision Time Skew Estimation and Correction
Technique for Time-Interleaved ADCs" (the skew paper), Sections III to VII and Appendices A to C. The spur locations
and the sign of the correlation loop gain follow "Correlation-based sample-time error calibration" in IEICE
Electronics Express (the IEICE letter), Sections 2 and 3.

The main path is shown below. Every unit after capture works on whole frames of M samples, one frame per clock.

.. code-block:: text

    lanes[M] --> CAPTURE --> OFFSET/GAIN --> COARSE --> FINE --> OUTPUT --> AXI4-Stream
                   |  tags        ^ o, g       ^ tau    ^ tau, tau^2/2 |
    skip request <-+- SCHEDULER --+-- frame descriptors -+--------------+--> CORRELATORS
                          |                                                    |
                          +--> SUPERVISOR <--- residue --- SOLVER, STORE <-----+
    APB4 <------------> REGISTERS, STAGING BANK, COEFFICIENT BANKS A/B

1.1 Parameters
--------------

The block has three parameters. The table below lists them with the configurations that are built and tested.

===========  ==============  ===========================================================
Parameter    Values          Meaning
===========  ==============  ===========================================================
M            2, 4, 8, 16     Number of sub-ADCs and of samples per frame
N            10, 12, 14      Sub-ADC word width in bits
THIRD_ORDER  0, 1            Third-order Taylor term, 1 by default where N = 14, else 0
===========  ==============  ===========================================================

The tested configurations (M, N) are (16, 12), (8, 12), (4, 12), (2, 12), (16, 10), (16, 14) and (2, 14), each
with THIRD_ORDER at its default. The default is (16, 12). THIRD_ORDER adds the terms marked as third-order in
Sections 6.1, 6.4 and 6.5 and the register ACT_SKEW3. With THIRD_ORDER = 0 these terms are absent, the arithmetic is
that of the same equations with them taken as zero, and the addresses of ACT_SKEW3 are not listed (Section 12.2).
THIRD_ORDER = 1 is legal only where the filter package holds a third-derivative filter for (M, N), which it does for
N = 14, and elaboration stops with an error elsewhere. Software can tell whether the term is built from a read of
ACT_SKEW3[0], which answers PSLVERR where it is not.

1.2 Notation
------------

Integers are two's complement. ``a >>> s`` is an arithmetic right shift, which is the floor of a / 2^s. ``a << s`` is
a left shift. ``round(a, s)`` means ``(a + 2^(s-1)) >>> s`` for s > 0 and ``a`` for s = 0, which rounds half up.
``clog2(v)`` is the smallest k with 2^k >= v for v >= 1 and 0 for v = 0. ``sat(a, w)`` limits a to the range of a
signed w-bit integer. Every intermediate sum and product that is not explicitly rounded or saturated is carried at full
width, so it never overflows. Only the rounding and saturation points stated here change a value.

2 Ports
=======

The block has the ports below. Lane s of a packed lane bus occupies bits [s*W +: W] for a field of W bits.

========================  =====  ========  ===================================================================
Port                      Dir    Width     Meaning
========================  =====  ========  ===================================================================
``clk_i``                 in     1         Clock
``rst_ni``                in     1         Reset, active low, asserted asynchronously
``adc_skw_word_i``        in     M*N       Sub-ADC words, lane s from sub-ADC s
``adc_skw_valid_i``       in     M         Word present on lane s in this clock
``adc_skw_early_i``       in     M         Word on lane s comes from an early-terminated conversion
``skw_div_skip_o``        out    1         Skip request to the ring divider, one clock per skip
``skw_axis_tdata_o``      out    16*M      Corrected samples, position p in bits [16p +: 16]
``skw_axis_tuser_o``      out    M         Overrange flag of position p in bit p
``skw_axis_tvalid_o``     out    1         AXI4-Stream TVALID
``axis_skw_tready_i``     in     1         AXI4-Stream TREADY
``apb_skw_psel_i``        in     1         APB4 PSEL
``apb_skw_penable_i``     in     1         APB4 PENABLE
``apb_skw_pwrite_i``      in     1         APB4 PWRITE
``apb_skw_paddr_i``       in     12        APB4 PADDR (byte address)
``apb_skw_pwdata_i``      in     32        APB4 PWDATA
``apb_skw_pstrb_i``       in     4         APB4 PSTRB
``apb_skw_pprot_i``       in     3         APB4 PPROT, ignored
``skw_apb_prdata_o``      out    32        APB4 PRDATA
``skw_apb_pready_o``      out    1         APB4 PREADY
``skw_apb_pslverr_o``     out    1         APB4 PSLVERR
``skw_irq_o``             out    1         Interrupt, active high, level
========================  =====  ========  ===================================================================

3 Frames, rotation and skips
============================

3.1 Frames and tags
-------------------

Aggregate sample n = f*M + p is position p (0 to M-1) of frame f. Without intervention, sub-ADC s takes position s of
every frame. Each frame carries a rotation ``rot`` (0 to M-1), and the sample at position p of frame f is taken by
sub-ADC ``tag = (p + rot_f) mod M``. The tag of a sample selects its offset, gain and skew coefficients and its
accumulators. Because every sub-ADC appears once in every frame, a frame's coefficients are the sub-ADC coefficients
rotated by ``rot``.

3.2 Skip frames and early termination
-------------------------------------

A skip frame is a frame in which the sub-ADC that would have taken position 0 waits one turn. For a skip frame f,
``rot_f = (rot_(f-1) + 1) mod M``. For every other frame, ``rot_f = rot_(f-1)``. The rotation therefore counts skips
modulo M, and the skipped sub-ADC walks through every lane, the last lane included, after which the rotation wraps to
0. Skip frames may follow one another.

Because every sub-ADC except the waiting one samples one slot earlier in a skip frame, the conversions of positions 1
to M-1 of the frame before each skip frame are cut short by one slot. These M-1 samples are the early-terminated
samples. Position 0 of that frame and every sample of a frame not followed by a skip frame are full conversions. The
rule holds for consecutive skip frames too, so a frame that is itself a skip frame and is followed by another has
early-terminated samples at positions 1 to M-1.

An early-terminated word has its ``U = ceil(N/M)`` least significant bits unresolved. The table below gives U for the
tested configurations.

========  ===  ===  ===  ===
N \\ M    2    4    8    16
========  ===  ===  ===  ===
10                       1
12        6    3    2    1
14                       1
========  ===  ===  ===  ===

4 Lane interface and capture
============================

4.1 Arrival timing
------------------

Every sub-ADC converts one sample per clock. The array retimes its lanes in two groups. Lanes 0 to M/2-1 form group 0
and lanes M/2 to M-1 form group 1. Frame f has a nominal clock t_f, and ``t_(f+1) = t_f + 1``. The word of frame f
taken by sub-ADC s arrives on lane s in clock ``t_f + d_s``, where d_s is 0 for group 0 and 1 for group 1. An
early-terminated conversion ends one slot sooner within the same clock, so early termination does not move a word's
arrival clock, and the arrival window of one frame is two clocks wide at every M.

After lock every lane carries exactly one word in every clock. Two words of one lane never meet in one clock under this
timing, because the sampling instants of a sub-ADC are at least M-1 slots apart and every conversion ends inside the
clock that follows its sampling clock. The array model checks this and stops the test if a lane ever has two words for
one clock.

4.2 Lock
--------

Capture assigns words to frames by the clock in which they arrive, never by their order on a lane. Frame 0 is defined
by lock. The block is in reset until the second rising edge of ``clk_i`` at which ``rst_ni`` is sampled high, and the
lane inputs are first sampled at the third such edge. The first clock after reset in which ``adc_skw_valid_i[0]`` is
high is ``t_0``, the nominal clock of frame 0, and frames are numbered from there. Words on other lanes before lock are
ignored without being counted, and so are group 1 words in ``t_0``, which belong to frame -1.

If lane 0 has no word in any of the first 1024 clocks whose lane inputs are sampled after reset, the status bit
LOCK_TIMEOUT is set in the 1024th of them and capture keeps waiting. A later lane 0 word still locks.

4.3 Missing words
-----------------

After lock every lane is expected in every clock from its first frame-0 clock on. A lane whose valid bit is low in an
expected clock has a missing word. Capture substitutes the value 0 for it, without mid-code fill, takes its
early-termination flag as the expected one, marks the frame bad and adds one to MISSING_CNT. A late word is therefore
seen as a missing word followed by a word taken for the following frame, and a word that is lost only affects its own
frame. No lane error can shift a lane by a frame.

4.4 Early-termination check
---------------------------

For every frame f, capture compares the received early-termination flags with the schedule. The expected pattern is
no flag on any lane when frame f+1 is not a skip frame, and flags on every lane except lane ``rot_f`` when it is.
A missing word counts as matching. A received pattern is a skip pattern for rotation r when exactly M-1 lanes are
flagged and lane r is the one that is not. The outcome for frame f is decided as follows.

======================================================  ==============================================================
Received pattern                                        Outcome
======================================================  ==============================================================
Equal to the expected pattern                           Accepted
Skip pattern for r != rot_f, skip expected              Rotation error
Skip pattern for any r, no skip expected                Rotation error
Any other difference                                    Early-termination error
======================================================  ==============================================================

An early-termination error marks the frame bad, adds one to ET_ERR_CNT and sets ET_ERR. A rotation error adds one to
ROT_ERR_CNT, sets ROT_ERR and latches a rotation fault that rejects every window until reset. In both cases every
sample is used as flagged. At M = 2 a single flag in a frame not followed by a skip frame is a skip pattern and
therefore a rotation error.

4.5 Sample marks
----------------

Capture places the word of sub-ADC ``(p + rot_f) mod M`` at position p of frame f. A word received with its flag set
has its U least significant bits replaced by the mid-code of that range, binary 10...0, whatever their received value.
A sample is clipped when every bit that its conversion resolved sits at one rail. For a full conversion that is a
word equal to -2^(N-1) or 2^(N-1)-1 as received. For a word received with its flag set it is a word whose upper N-U bits
equal the upper N-U bits of either value, whatever its U unresolved bits hold, because a conversion cut short at the
rail never resolves the low bits that would make it equal to the rail. The word after fill is the capture value x of
the sample.

5 Divider interface and skip schedule
=====================================

5.1 Skip request
----------------

``skw_div_skip_o`` is high for one clock per skip. A request in clock c makes frame f with ``t_f = c + 4`` a skip frame.
The array and its divider share ``rst_ni`` as a port contract. While ``rst_ni`` is low the array presents no valid
words, its divider returns to rotation 0 and drops pending requests, and conversions under way are not delivered. After
reset the divider and the block both start with rotation 0.

5.2 Schedule
------------

Skips are scheduled on the frame number. Windows are numbered w = 0, 1, 2 and so on from lock (Section 8), and
window w has the rate ``rate_w = w mod 3`` and the skip period ``P_w = 2^(LOG2_PERIOD - rate_w)``, with the LOG2_PERIOD
of that window. The skip period therefore cycles through PERIOD, PERIOD/2 and PERIOD/4 in successive windows, where
``PERIOD = 2^LOG2_PERIOD``. Frame f is a skip frame when f >= 64, the window that contains f has intervention enabled,
and ``f mod P_w = (PHASE + D_w) mod P_w`` with the PHASE of that window. A window contains its measured frames and its
gap. D_w is the skip dither of window w, the state of a 16-bit Galois shift register. D_0 is 0xACE1, and
``D_(w+1) = (D_w >> 1) XOR (0xB400 if bit 0 of D_w is 1, else 0)``. The register steps once per window whether
intervention is enabled or not.
Frames before 64 are never skip frames. With M*PERIOD dividing L, every L consecutive frames hold a whole number of
rotation cycles at each of the three periods, so every sub-ADC is skipped equally often within a window and every pair
correlator sees the same number of pairs.

Any fixed skip period makes one tone near each k*fs/M look stationary to every sub-ADC. At period P that is the tone at
``k*fs/M + k*fs/(M^2*P)`` (to first order), because each skip takes back the phase drift of the preceding P frames. Such
a tone appears to the offset and gain estimators as a per-sub-ADC offset, and to the pair correlators as skew. A tone
that is stationary, or drifts by half a cycle per window, at one of the three periods drifts by at least one whole cycle
per window at another. The agreement check of Section 9.7 uses this to hold a loop whose estimate is biased by such a
tone. A tone that drifts by a fraction of a cycle per window keeps that fraction at every period, so the check alone
leaves a bias of the order of the tone amplitude divided by pi times the largest drift. The dither moves the skip phase
from window to window, but for a tone close to k*fs/M it turns the phase of that bias by little. Once a loop has
converged, the precision watch of Sections 9.7 and 10.2 holds such windows when their estimate lies far above the
precision the loop has reached.

6 Correction arithmetic
=======================

6.1 Formats
-----------

The table below lists the number formats of the main path. Fraction bits are counted below the sample LSB for samples
and below 1 for coefficients. Skews are in units of the aggregate sample period Ts.

================  ======  =========  =========================================================
Quantity          Width   Fraction   Range or rule
================  ======  =========  =========================================================
x (capture)       N       0          Signed word after fill
y (offset, gain)  N+6     4          Signed, no saturation needed
offset o (bank)   16      6          sat(round(o_store, 16), 16)
gain g (bank)     16      16         sat(round(g_store, 16), 16), applied as 1+g
o_store           32      22         [-512, 512) LSB
g_store           32      32         [-0.5, 0.5)
skew tau (store)  22      24         [-0.125, 0.125) Ts
tau1              17      18         round(tau, 6)
tau2              16      22         Unsigned, round(tau_int^2, 27)
tau3              17      27         Third-order only, round(tau1 * tau2 * 43691, 30)
================  ======  =========  =========================================================

Here ``tau_int`` is the integer store value of tau, and tau2 is tau squared over two at 22 fraction bits. tau3 is tau
cubed over six at 27 fraction bits, formed from tau1 and tau2 as the bank holds them, with 1/3 taken as 43691 / 2^17.
Its magnitude is at most 43691. tau1, tau2 and tau3 are computed once when a coefficient enters a bank, by a host
load, a rollback or an update alike, so no power of tau is formed per sample. Where THIRD_ORDER = 0, tau3 is zero.

6.2 Bank selection
------------------

Every frame carries a bank bit. All coefficients that frame f needs come from the bank of frame f, taken for the tag
of each position. A filter that spans neighbouring frames uses the values of those frames, each computed with its own
frame's bank.

6.3 Offset and gain
-------------------

With o and g the coefficients of the sample's tag::

    d = (x << 6) - o
    y = round(d * (2^16 + g), 18)

6.4 Coarse correction
---------------------

The coarse differentiator hc has 23 antisymmetric taps ``hc[k]`` of 9 bits with HC_FRAC = 8 fraction bits from the
filter package ``skw_filter_pkg``. The table below gives taps 0 to 11, and ``hc[22 - k] = -hc[k]``.

==========  ====  ===  ===  ===  ===  ===  ===  ===  ===  ====  ===  ===
k           0     1    2    3    4    5    6    7    8    9     10   11
hc[k]       3     -5   8    -12  18   -25  36   -51  75   -122  252  0
==========  ====  ===  ===  ===  ===  ===  ===  ===  ===  ====  ===  ===

Tap k multiplies the sample 11 - k positions ahead, so with tau1 of the sample's tag::

    c[n]  = sum over k of hc[k] * y[n + 11 - k]
    yc[n] = y[n] - round(c[n] * tau1, HC_FRAC + 18)

With THIRD_ORDER = 1 the coarse stage is of second order. It also cancels the coarse stage's own second-order error,
``tau^2/2 x'' - tau hc * (tau x')`` (the skew paper, Appendix B), so that only third-order terms of it reach the fine
filters. Three short filters of the package are added: ``hc2`` (HC2_TAPS = 3 symmetric taps with HC2_FRAC = 1
fraction bit), and ``gin`` and ``gout`` (GIN_TAPS = GOUT_TAPS = 5 antisymmetric taps with GIN_FRAC = GOUT_FRAC = 1
fraction bit). The table below gives their taps.

=======  ===  ===  ===  ===  ===
k        0    1    2    3    4
=======  ===  ===  ===  ===  ===
hc2[k]   4    -8   4
gin[k]   -1   2    0    -2   1
gout[k]  -1   2    0    -2   1
=======  ===  ===  ===  ===  ===

hc2 approximates the second derivative and gin and gout the first derivative, each within a bound of its own that varies
with frequency (Section 6.5). gout acts on the product of tau and x', which spreads over the whole band wherever the
skews differ between sub-ADCs, so its bound covers the band to pi. The bounds are loose at low frequencies, where the
terms are small, and the shortest filters that meet them are far from derivatives there. With C2 = (HC2_TAPS-1)/2, GI =
(GIN_TAPS-1)/2, GO = (GOUT_TAPS-1)/2, and tau1 and tau2 of each sample's own tag from the bank of that sample's own
frame::

    c2[n] = sum over k of hc2[k] * y[n + C2 - k]
    gi[n] = sum over k of gin[k] * y[n + GI - k]
    p[n]  = round(gi[n] * tau1[n], GIN_FRAC + 18)
    c3[n] = sum over k of gout[k] * p[n + GO - k]
    yc[n] = y[n] - round(c[n] * tau1[n], HC_FRAC + 18) - round(c2[n] * tau2[n], HC2_FRAC + 22)
                 + round(c3[n] * tau1[n], GOUT_FRAC + 18)

This is ``y - tau (hc * y) - tau^2/2 (hc2 * y) + tau (gout * (tau (gin * y)))``. The intermediate p keeps 4 fraction
bits, and each p[n + j] carries the tau1 of its own sample, so a neighbour in another frame uses that frame's rotation
and bank. GI + GO is at most 11 and C2 at most 11, so the second-order stage reaches no further than hc.

The magnitude error ``|jw - Hc(w)|`` of its frequency response is at most 0.0219 for ``|w| <= 0.88 pi``. One filter
serves all twelve (M, N) pairs of the package (M of 2, 4, 8 and 16, N of 10, 12 and 14), and the coarse residual
(the skew paper, Appendix B) weighs most at (2, 14), so the bound is set there by the coarse share of the noise
budget in Section 6.5. At 0.88 pi the magnitude error is 0.0204, or 0.74% of w. The skew paper's experiments use a
9-tap coarse filter of 4-bit taps, but the paper does not list the taps, so that filter's error cannot be compared
with this one.

6.5 Fine correction
-------------------

The first-derivative filter h1 has L1 taps with B1 fraction bits and the second-derivative filter h2 has L2 taps with
B2 fraction bits, both from ``skw_filter_pkg`` for the configuration (M, N). With H1 = (L1-1)/2 and H2 = (L2-1)/2::

    d1[n] = sum over k of h1[k] * yc[n + H1 - k]
    d2[n] = sum over k of h2[k] * yc[n + H2 - k]
    xf[n] = y[n] - round(d1[n] * tau1, B1 + 18) - round(d2[n] * tau2, B2 + 22)

With THIRD_ORDER = 1 the third-derivative filter h3 of L3 taps with B3 fraction bits adds the third Taylor term.
With H3 = (L3-1)/2::

    d3[n] = sum over k of h3[k] * yc[n + H3 - k]
    xf[n] = y[n] - round(d1[n] * tau1, B1 + 18) - round(d2[n] * tau2, B2 + 22) - round(d3[n] * tau3, B3 + 27)

h3 is no longer than h1, so the fine stage reaches no further than before. Here y[n] and the coefficients belong to
sample n. The derivative output for the estimator is
``yd[n] = d1[n] >>> (B1 + 4)``, in LSB per Ts.

The table below gives the tap counts and fraction bits of the fine filters of each built configuration, with those of
h3 where THIRD_ORDER = 1.

========  ==  ==  ==  ==  ==  ==
(M, N)    L1  B1  L2  B2  L3  B3
========  ==  ==  ==  ==  ==  ==
(16, 12)  29  9   5   4
(8, 12)   29  9   7   3
(4, 12)   29  10  7   3
(2, 12)   29  10  5   4
(16, 10)  21  8   3   2
(16, 14)  35  12  9   5   7   0
(2, 14)   37  12  9   5   5   1
========  ==  ==  ==  ==  ==  ==

h1 and h3 are antisymmetric and h2 is symmetric, ``h1[H1 + j] = -h1[H1 - j]``, ``h3[H3 + j] = -h3[H3 - j]`` and
``h2[H2 + j] = h2[H2 - j]``, so the centre taps of h1 and h3 are zero. Tap H - j multiplies the sample j positions
ahead. The table below gives h1[H1 - j] from the centre out.

==  ========  =======  =======  =======  ========  ========  =======
j   (16, 12)  (8, 12)  (4, 12)  (2, 12)  (16, 10)  (16, 14)  (2, 14)
==  ========  =======  =======  =======  ========  ========  =======
1   506       506      1013     1013     252       4056      4058
2   -244      -245     -489     -489     -121      -1969     -1973
3   154       154      308      309      74        1250      1255
4   -106      -106     -213     -213     -51       -875      -881
5   76        76       153      153      34        640       647
6   -55       -56      -112     -112     -24       -476      -484
7   40        40       81       82       17        356       365
8   -29       -29      -59      -59      -11       -266      -275
9   20        21       42       42       7         196       205
10  -14       -14      -28      -29      -4        -142      -150
11  9         9        19       19                 101       108
12  -5        -6       -12      -12                -70       -76
13  3         3        7        7                  46        52
14  -2        -2       -3       -4                 -29       -34
15                                                 17        21
16                                                 -9        -12
17                                                 4         6
18                                                           -2
==  ========  =======  =======  =======  ========  ========  =======

The table below gives h2[H2 - j] and h3[H3 - j] in the same way.

==============  =====  =====  =====  =====  =====
Filter          j = 0  j = 1  j = 2  j = 3  j = 4
==============  =====  =====  =====  =====  =====
h2 at (16, 12)  -50    31     -6
h2 at (8, 12)   -26    15     -3     1
h2 at (4, 12)   -26    15     -3     1
h2 at (2, 12)   -50    31     -6
h2 at (16, 10)  -14    7
h2 at (16, 14)  -102   62     -14    5      -2
h2 at (2, 14)   -102   62     -14    5      -2
h3 at (16, 14)  0      -4     4      -3
h3 at (2, 14)   0      -6     6
==============  =====  =====  =====  =====  =====

The coarse and fine filters share one noise budget. The skews of a part are drawn from a normal distribution of
standard deviation 0.01 Ts and referenced to their mean. A full-scale tone at w is sampled at (n + tau) Ts and
corrected as Sections 6.4 and 6.5 give at the default THIRD_ORDER of (M, N), with the integer taps of the package
and with exact tau, tau^2/2 and tau^3/6. The power of the difference between xf and the tone sampled at n Ts is taken
in full, with no truncation of the Taylor series. Added to it is the rounding of y and of every product to 4 fraction
bits, of p to 4 fraction bits, of tau1 to 18 and of tau3 to 27 fraction bits (the last row of the table below). The
sum, over the quantization noise of the N-bit output (1/12 LSB^2), is the share of the part at that tone, and the
figure of the part is its largest share over the tones up to 0.88 pi. At a tone pi k/M the spurs of +w and -w fall on
the same bins, so every such tone up to 0.88 pi is included at its worst phase, and the part of the error in the
signal's own bin, which only changes the gain and phase of the tone, is left out. The 98th percentile of the figure
over the parts must not exceed 1.

Without the third-order term the coarse stage leaves its own second-order error, ``tau^2/2 x'' - tau hc * (tau x')``
(the skew paper, Appendix B, equations (46) to (48)), in yc. The filter h1 passes that error on to the output and tau
multiplies it again, and together with the Taylor series' own third term, ``tau^3/6 x'''``, this third-order error is
not small against the quantization noise of a 14-bit output. The second-order coarse stage cancels the first and h3
the second, which is why THIRD_ORDER is on by default at N = 14. The two terms have opposite signs, so h3 alone makes
the figure worse, and with short coarse filters so can the coarse half alone. Both halves are therefore built under
one parameter.

The budget holds at every pair of the package, at the 14-bit pairs with the third-order term. The filters are designed
to a split of the noise among the terms of the error: the h1 error ``tau (jw - H1(w))``, the h2 error
``tau^2/2 (-w^2 - H2(w))``, the coarse residual ``-tau h1 * (tau (jw - Hc(w)))``, which is the skew paper's equation
(50) taken through the actual h1, and with the third-order term the errors of hc2, gin, gout and h3. A bound that
varies with w is the error at w that alone, with every other filter ideal, brings the 98th-percentile part to the
quantization noise after h1 and tau, times the square root of the share (for gout the error is taken at every spur of
p, whose M - 1 spurs share the power). The table below gives the split. Each share is the power of that term alone
for the 98th-percentile part, and the rest of the noise covers the correlation of the terms, whose percentiles do not
add, and the higher-order terms.

========  ==================================  ==================================================================
Term      Share of the quantization noise     Bound
========  ==================================  ==================================================================
h1        0.30                                ``sqrt(0.30) * sqrt(2M / (3 chi2(0.98, M - 1))) / (2^N sigma_tau)``
h2        0.10                                ``sqrt(0.10)`` times the bound of equation (33) at zero h1 error
hc        0.15 at (2, 14), less elsewhere     0.0219 (Section 6.4)
hc2       0.05                                Varies with w, 1.77 at its lowest
gin       0.05                                Varies with w, 0.96 at its lowest
gout      0.20                                Varies with w, 0.64 at its lowest
h3        0.05                                ``sqrt(0.05) * sqrt(24M / kappa6) / (2^N sigma_tau^3)``
Rounding  ``3 * 2^-8 + (2^(N-1) w)^2 2^-37``  Set by the formats of Section 6.1, and with the third-order term
                                              ``4 * 2^-8 + (2^(N-1) w^3)^2 2^-55`` more
========  ==================================  ==================================================================

Here ``sigma_tau`` is 0.01 Ts, the standard deviation of the draw. ``kappa6`` is the 0.98 quantile of the sum over the
sub-ADCs of the sixth power of the skews referenced to their mean, with the skews taken in units of sigma_tau, and
``chi2(0.98, M - 1)`` is the 0.98 quantile of a chi-squared variable of M - 1 degrees of freedom, which the sum of their
squares in the same units follows. The skew paper's equation (30) takes (1 - 1/M) times one of M degrees of freedom
instead, so its bound (31) lies 18% above the h1 term's full share at M = 2 and 6% at M = 4. Both filters also meet the
skew paper's own bounds, equation (31) for h1 (0.0141 at M = 8 and N = 12) and equation (33) for h2.

6.6 Output rounding
-------------------

The output sample is ``r[n] = sat(round(xf[n], 4), N)``. The overrange flag of the sample is set when the saturation
changed the value. The stream lane carries r MSB-aligned, ``r << (16 - N)``, with the low 16 - N bits zero.

6.7 First output frame
----------------------

The filters reach up to 16 frames back at M = 2, and the samples before frame 0 are undefined. The stream therefore
starts with frame 16. Frames 0 to 15 pass through the pipeline and feed the filters of later frames, but are never
presented.

7 Output stream
===============

7.1 Beats
---------

Every frame from frame 16 on produces one beat with TDATA and TUSER as in Section 6.6. The stream is fixed-rate.
An output register holds the pending beat. At each rising edge a new frame enters the output register when TVALID is
low or TREADY is high, and is otherwise discarded. Every discarded frame adds one to OVERFLOW_CNT and sets OVERFLOW.
While TREADY is low the pending beat stays stable. TREADY low for one clock therefore discards exactly one frame, and
the latency of every frame that is presented is unchanged. TVALID is low until frame 16 reaches the output, and low
while the block is in reset.

7.2 Latency
-----------

The latency is counted from the nominal clock t_f of a frame to the clock in which its beat is first presented. It is
constant for a configuration, identical for skip frames and every other frame, and at most 40 clocks. The table below
gives the latency of each built configuration, with THIRD_ORDER at its default. At (16, 14) the chain of the
third-order coarse term through p adds one clock. At (2, 14) it runs beside the longer look-ahead of hc and adds
none.

========  =======
(M, N)    Clocks
========  =======
(16, 12)  21
(8, 12)   23
(4, 12)   27
(2, 12)   33
(16, 10)  21
(16, 14)  24
(2, 14)   35
========  =======

8 Calibration windows
=====================

8.1 Window timeline
-------------------

Windows follow one another without overlap. Window 0 starts at frame 64, and window w+1 starts at
``start_(w+1) = start_w + L_w + 256``, where ``L_w = 2^LOG2_L`` is the window length sampled for window w. Frame offsets
j are counted from the window start. The table below lists the frames of a window.

========================  =====================  ===================================================================
Frame offset j            Name                   Event
========================  =====================  ===================================================================
0 to L-1                  Measured frames        Correlators and accumulators collect
L to L+207                Gap                    Sums latch, the solver and the offset and gain loops compute
L+208                     Decision frame         Host load pending and staging values sampled, action chosen
L+240                     Swap frame             Bank bit changes if the shadow bank was written. Settings of
                                                 window w+1 are sampled
L+256                     Next window start
========================  =====================  ===================================================================

The settings of window 0 are sampled at frame 48. A value is sampled in the nominal clock of the frame named, and an APB
write whose access phase ends before that clock is seen. A write whose access phase ends in that clock or later is seen
at the next sampling. The settings sampled for a window are LOG2_L, LOG2_PERIOD, PHASE, all CTRL bits, all STEP fields,
all REJECT fields, CLIP_MAX, all SUPV fields, AGREE_SHIFT and HOLD_LIMIT. They apply to the measurement of that window
and to its decision.

The swap frame lies 16 frames before the next window start, more than the combined look-back of the coarse and fine
filters, and more than 200 frames after the last measured frame. Every measured frame and every sample its filters reach
are therefore corrected with one bank.

The settings sampled for window w+1 are compared with those of window w. A change of LOG2_L, LOG2_PERIOD, PHASE,
INTV_EN or any STEP field restarts the agreement history of Section 9.7, and a change of any STEP field also returns
the gear of Section 10.2 to zero. Both take effect before the decision of window w+1.

8.2 Bank swap
-------------

Banks A and B hold the coefficients. The bank bit of a frame selects one of them as active. The other bank is the
shadow. A decision writes the store when it carries out a host load, restores the snapshot, or applies the update of at
least one loop. The store's values are then written into the shadow bank, and the bank bit toggles from the swap frame
of the same window on, even when no value differs from the active bank. A decision that writes nothing (a refused load,
a frozen or disabled loop, a rejected window, or updates all held by saturation) leaves the bank bit alone. The bank bit
changes at no other frame. After reset both banks and the store hold zero and the bank bit is 0. The swap clock is the
nominal clock of the swap frame, the first clock in which the new bank is active.

9 Estimation and loop arithmetic
================================

9.1 Multipliers
---------------

Mitchell's product of two signed integers a and b is defined from their magnitudes ``|a|`` and ``|b|``. It is 0 when
either is 0. Otherwise, with ``ka = floor(log2 |a|)``, ``kb = floor(log2 |b|)``, Q = 16,
``fa = (|a| - 2^ka) << (Q - ka)`` and ``fb = (|b| - 2^kb) << (Q - kb)``, and ``s = fa + fb``::

    mag = ((2^Q + s) << (ka + kb)) >> Q        when s < 2^Q
    mag = (s << (ka + kb + 1)) >> Q            otherwise

The product is mag when a and b have the same sign, and -mag otherwise. The leading-one product of a and b is
``2^(ka + kb)`` with the same sign rule, and 0 when either is 0.

9.2 Correlators
---------------

The correlators read the output samples r. A pair is two consecutive aggregate samples n and n+1 whose first sample
lies in a measured frame, so the pair that starts at position M-1 reaches into the next frame. A pair whose second
sample is position 0 of a skip frame is broken and excluded, because its samples do not come from adjacent sub-ADCs.
For each window::

    C_m = sum over unbroken pairs whose first sample has tag m of mitchell(r[n], r[n+1])
    S   = sum over unbroken pairs whose first sample has tag 0 of lop(r[n+1], yd[n])

where ``lop`` is the leading-one product. S uses the pair of sub-ADCs 0 and 1 wherever the rotation places it, so over
whole rotation cycles the derivative term averages over all positions of a frame.

9.3 Solver
----------

At the end of the measurement, with indices modulo M::

    e_m  = C_m - C_(m-1)
    k    = clog2(S)
    sh0  = k + clog2(M) + 4 - 24
    sh   = sh0 + min(SKEW_SHIFT + gear, SKEW_SHIFT_MAX)
    E_m  = sat(e_m >>> sh, 24)         (e_m << -sh when sh < 0)
    v_m  = sum over j of u(|m - j| circular) * E_j
    u(d) = (M^2 - 1) - 6 * d * (M - d)

The entries u(d) are 12M times the pseudo-inverse of U (the skew paper, Appendix A), and every row of them sums to zero,
so v sums to zero for any E, saturated or not. The common denominator 12M is replaced by ``2^(clog2(M) + 4)``. The
update of the skew store is ``tau_m + v_m``. The solver's arithmetic is only used when S > 0. When S <= 0, k is taken
as 0 for DIAG_DERIV, and the RES that DIAG_RESIDUE reports for the window is formed with that k.

The residue vector of the window is ``rho_m = sat(e_m >>> sh0, 32)`` (``e_m << -sh0`` when sh0 < 0), which does not
depend on the step, and the residue is ``RES = min(sum over m of |rho_m|, 2^32 - 1)``, an unsigned 32-bit value. The
direction product of two windows a and b is ``D = sum over m of sat(rho_m(a), 16) * sat(rho_m(b), 16)``, their
distance is ``G = sum over m of |sat(rho_m(a), 16) - sat(rho_m(b), 16)|`` and the size of window a is
``Z = sum over m of |sat(rho_m(a), 16)|``, all carried at full width.

9.4 Saturation
--------------

An update of a store is applied whole or not at all. If any updated entry would leave the range of its format
(Section 6.1), that store keeps its previous values. The skew, offset and gain stores are judged separately, and only a
loop that would otherwise apply its update (Section 11) is judged. SATURATE is set, and SAT_CNT counts one, for every
decision in which at least one loop was held by saturation.

9.5 Offset and gain loops
-------------------------

For each measured frame and tag, the sample after offset and gain correction is rounded to an integer,
``yi = round(y, 4)``. Per tag m over the measured frames, ``S1_m`` is the sum of yi and ``S2_m`` the sum of yi squared.
With ``LM = clog2(M)`` and ``LL = LOG2_L``::

    ko   = LL + LM + OFS_SHIFT + gear - 22
    A_m  = S1_m >>> ko                 (S1_m << -ko when ko < 0)
    dO_m = M * A_m - (sum over j of A_j)
    EP   = clog2(sum over j of S2_j) - LL - LM
    kg   = LL + LM + GAIN_SHIFT + gear + EP + 1 - 32
    B_m  = S2_m >>> kg                 (S2_m << -kg when kg < 0)
    dG_m = (sum over j of B_j) - M * B_m

Here gear is the gear that the solver of the same window uses (Section 9.3), so the offset and gain steps shrink with
the skew step once the residue stops falling. The updates act on the stores of Section 6.1, which carry 16 fraction
bits more than the banks. The new offset store is
``o_store_m + dO_m`` and the new gain store ``g_store_m + dG_m``. Both updates sum to exactly zero, so the sums of the
stored offsets and gains stay at their loaded values and the signal's own DC and overall gain are left alone. The extra
fraction bits keep the loops from stalling in a dead zone, because one unit of A_m is then far below one LSB of a
sub-ADC's mean.

9.6 Host load
-------------

The staging registers hold a skew, an offset and a gain per sub-ADC. A host load takes the staged values at the decision
frame. The skews are projected to zero mean exactly, with ``T`` the sum of the staged skews,
``q = T >>> clog2(M)`` and ``R = T - q*M``. Entries 0 to R-1 become ``stage_m - q - 1`` and the others
``stage_m - q``. The load is carried out when every projected skew is inside the store's range and the sums of the
staged offsets and of the staged gains each lie in the inner half of the range of M entries,
``-M * 2^14 <= sum over m of s_m < M * 2^14`` (a mean within 256 LSB for offsets and within 0.25 for gains). Each
entry is limited only by its field. The projected skews, the staged offsets and the staged gains are then written into
the store, the snapshot and the shadow bank, and a staged offset or gain s enters its store as ``s << 16``. Otherwise
the load is refused whole and nothing changes. The same rules apply while FREEZE is set or the loops are disabled.

The offset and gain updates sum to zero, so the stores keep the sums of the loaded values. A load whose mean sat at the
edge of the range would leave some entry no room to move in any direction that keeps the sum, and every later update
of that store would then be held by saturation. A mean in the inner half leaves the entries at least half the range
around it, so only a sub-ADC whose true deviation from the mean exceeds that can hold its loop. A bank entry is its
store entry rounded half up to the bank's format (Section 6.1), so it lies less than half a bank unit below that entry
or at most half a unit above it, and an entry limited by the saturation lies less than one unit below it. With S the
sum of the loaded values and K the number of limited entries, the sum read back from the active bank lies above
S - (M + K)/2 and at most at S + M/2 - K. A load whose sum lies that close to a limit of the inner half can therefore
be refused when the values read back after the loops have moved are staged and loaded again.

9.7 Agreement check
-------------------

With intervention enabled for a window, each loop applies its update only when its estimate agrees with those of the
last accepted windows at the two other rates of Section 5.2. The estimate of a loop is measured by a norm, listed in
the table below. Every norm is an unsigned 32-bit value, limited to 2^32 - 1.

=========  =====================================================
Loop       Norm
=========  =====================================================
Skew       ``RES`` (Section 9.3)
Offset     ``NO = min((sum over m of |dO_m|) >>> 16, 2^32 - 1)``
Gain       ``NG = min((sum over m of |dG_m|) >>> 16, 2^32 - 1)``
=========  =====================================================

The agreement history holds one entry per rate, each with a valid flag and the three norms. A loop agrees in window w
when the entries of both other rates are valid and, for each of them, the loop's norm in window w is at most its norm
in that entry shifted left by AGREE_SHIFT, compared at full width. The history is read before the window writes its
own entry. Every accepted window writes its three norms into the entry of its rate and makes it valid, whatever the
outcome of the check, the loop enables and FREEZE. A rejected window leaves the history alone. All three entries
become invalid after reset, a carried-out host load, a rollback and a settings change of Section 8.1, so every loop
holds until it has seen a window at each rate again. A load or rollback invalidates the entries after the window has
written its own, so no entry stays valid.

A loop that does not agree is held for the window and its hold bit in DIAG_CAUSE is set (Section 10.1). With
intervention disabled for the window every loop agrees, and only a deficit hold (Section 10.2) can set a hold bit.

An input can starve a rate. A tone stationary at one rate with S <= 0 there rejects every window of that rate, so the
entry of that rate would never become valid and every loop would hold for as long as the tone plays. The supervisor
therefore keeps a miss count per rate, 4 bits wide and saturating at 15. Every rejected window adds one to the count of
its rate and every accepted window clears it. Reset clears all three counts, and nothing else changes them, because the
input, not the loop, starves a rate. When HOLD_LIMIT is not zero, a rate whose miss count is at least HOLD_LIMIT is
left out of the check, whether its entry is valid or not, so a stale entry from before the starvation holds nothing.
The loop agrees when every entry that is not left out is valid and passes. With HOLD_LIMIT zero no rate is left out.
A starved rate is left out after HOLD_LIMIT of its windows, so a loop holds for at most 3 * HOLD_LIMIT windows because
of it, while the rates that do measure still check each other. When both other rates are left out, nothing is compared
and the loop agrees, as with intervention disabled, so that no loop waits on windows that cannot come. The
stationary-tone protection then lapses until a window of another rate is accepted again.

Static mismatch gives the same estimate at every rate, and an estimate that shrinks while a loop converges stays
inside the check. A tone stationary at one rate gives a large estimate at that rate and a small one at a rate where it
drifts by whole cycles, so the loop is held in the window of the biased rate.

.. rubric:: Offset and gain precision watch

The offset and gain loops each have a precision watch, which holds a converged loop on windows far worse than the
precision it has reached, as the precision watch of the skew loop does (Section 10.2). Each of the two loops keeps a
precision level XPREC (OPREC for the offset loop, GPREC for the gain loop), unsigned with REF_FRAC fraction bits
(Section 10.2) and 32 integer bits, and the signs of the update of the last window that went through its steps, one
sign per sub-ADC, each -1, 0 or +1. The level and the signs have a valid flag each. Reset, a rollback and a
carried-out host load make both invalid, the last two after the window's own steps, and nothing else does.

With intervention enabled, every accepted window takes each of the two loops through the steps below, after the
agreement check and whatever the loop enables, FREEZE and a pending host load. NX is the loop's norm (NO or NG) and
dX its update (dO or dG) in the window. With intervention disabled nothing of this runs and the state stays as it is.

1. ``N = max(NX, 1)``.
2. The signs stored before the window are its previous signs. The signs of the entries of dX are then stored and
   made valid.
3. If XPREC is invalid, it is set to ``N << REF_FRAC`` and made valid, the loop is not held and the remaining steps
   are skipped.
4. The deficit of the window is ``d = clog2(N) - clog2((XPREC + 2^REF_FRAC - 1) >> REF_FRAC) - 3``. The window
   confirms the loop when neither other rate is left out, the entries of both other rates are valid, the loop's norm
   E in each of them satisfies ``E >> AGREE_SHIFT <= N <= E << AGREE_SHIFT``, the previous signs are valid and the
   sum over m of the sign of dX_m times its previous sign is positive. The entries are those the agreement check
   reads.
5. When d > 0 and the window does not confirm the loop, the loop does not agree in the window. It is held and its hold
   bit is set, as after a failed agreement check.
6. XPREC is set to ``N << REF_FRAC`` when that is less than XPREC, and to
   ``min(N << REF_FRAC, XPREC + (XPREC >> 4))`` otherwise.

The watch only adds holds, so a loop that fails the agreement check stays held. A window confirms the loop when the
two other rates measured a norm within the agreement factor of its own and its update keeps the direction of the
previous one, as with a real change of the part.

10 Supervisor
=============

10.1 Window acceptance
----------------------

A window is accepted when none of the causes in the table below holds. Each cause has a bit in DIAG_CAUSE.

=====  ===========  ==================================================================================
Bit    Cause        Condition
=====  ===========  ==================================================================================
0      BAD_FRAME    A measured frame or the frame after the last measured frame was marked bad
1      ROTATION     The rotation fault is latched by a frame at least 3 frames before the decision frame
2      LOW_POWER    EP < PWR_MIN_EXP, with EP signed (Section 9.5)
3      CLIP         More than CLIP_MAX clipped samples in the measured frames
4      STUCK        Some sub-ADC delivered the same upper N-U bits in every measured frame, none missing
5      DERIVATIVE   S <= 0, k < DEXP_MIN or k > DEXP_MAX
=====  ===========  ==================================================================================

Bits 6 to 8 of DIAG_CAUSE report the holds of an accepted window. A loop is held when it fails the agreement check
of Section 9.7 or, for the offset and gain loops, when the precision watch of that section holds it. A deficit hold of
the precision watch of Section 10.2 holds all three loops. A hold keeps a loop's coefficients but does not reject the
window. The table below lists the bits.

=====  ===========  ==================================================================================
Bit    Cause        Condition
=====  ===========  ==================================================================================
6      SKEW_HOLD    The skew loop does not agree, or a deficit hold
7      OFS_HOLD     The offset loop does not agree or its precision watch holds it, or a deficit hold
8      GAIN_HOLD    The gain loop does not agree or its precision watch holds it, or a deficit hold
=====  ===========  ==================================================================================

A rejected window has bits 6 to 8 clear.

Under silence the power check rejects every window, and under full-scale clipping the clip check does, so no
coefficient moves.

10.2 Precision and residue watch
--------------------------------

The supervisor watches the residue of the skew loop. A precision watch holds windows whose estimate is far worse than
the precision the loop has reached, and a residue watch sets the gear, takes snapshots and orders rollbacks. A window
is ready when it is accepted, no host load is pending, FREEZE is clear, SKEW_EN is set and the skew loop agrees
(Section 9.7). Every ready window goes through the precision watch, with intervention enabled or disabled. A ready
window whose skew update would not saturate is watched, and it then goes through the residue watch whether its update
is applied or held by the deficit. Saturation is judged by the range of Section 9.4 also for a window held by the
deficit, which sets no SATURATE. The skew update of a window is applied when the window is ready, is not held by the
deficit and its update does not saturate. Both watches compare the residue at the scale ``R = RES << REF_FRAC``, with
REF_FRAC = 15 fraction bits.

.. rubric:: Precision watch

The precision watch keeps the state listed in the table below. Reset makes every valid flag invalid and clears KREF
and its count.

==========  =================================  ==============================================================
State       Format                             Meaning
==========  =================================  ==============================================================
PREC        As REF, with a valid flag          Precision reached by the residue
KREF        6 bits, as k in DIAG_DERIV         Highest derivative exponent of recent ready windows
KREF count  4 bits                             Ready windows with k < KREF since KREF was last set or lowered
SAVED       Gear, with a valid flag            Gear in effect before deficit holds raised it
LAST        Residue vector, with a valid flag  Residue vector rho of the last ready window (Section 9.3)
==========  =================================  ==============================================================

Every ready window goes through the steps below in order. Steps 3 and 4 use PREC and KREF as they stood before the
window, and so does step 7, with the gear that the solver of the window uses.

1. The vector in LAST is the previous vector of the window when LAST is valid, and otherwise the window has no
   previous vector. The window's own residue vector then becomes LAST, which is made valid.
2. If PREC is invalid, PREC is set to R and made valid, KREF is set to k and its count to zero, and the remaining
   steps are skipped. The window is then neither held, directed nor confirmed, and it does not restart the residue
   watch.
3. The deficit of the window is ``d = max(0, clog2(RES) - clog2(P) - 2) + max(0, KREF - k - 1)``, where
   ``P = (PREC + 2^REF_FRAC - 1) >> REF_FRAC`` is PREC rounded up to an integer.
4. The window is directed when it has a previous vector, the direction product D of its residue vector with the
   previous vector is positive (Section 9.3) and ``k >= KREF - 1``. A directed window is confirmed when the distance
   G of the two vectors also satisfies ``G <= P << 2`` or ``G <= Z >> 2``, with Z the size of the window.
5. PREC is set to ``PREC - ((PREC - R) >> 1)`` when R < PREC. Otherwise it is set to
   ``min(R, PREC + (PREC >> 4))`` when SAVED is invalid and keeps its value when SAVED is valid.
6. When k >= KREF, KREF is set to k and its count to zero. Otherwise one is added to the count, and when the count
   would reach 16, KREF falls by one and the count returns to zero.
7. A window with d > 0 that is not confirmed is held by the deficit unless it is directed, SAVED is invalid and
   ``d <= 2``. If SAVED is invalid, a held window copies the gear into SAVED, which is made valid, and the gear stays
   as it is. If SAVED is valid, a held window that is not directed sets the gear to
   ``max(gear, min(2 * (d + 2), SKEW_SHIFT_MAX - SKEW_SHIFT))`` and the gear run to zero, and a held window that is
   directed leaves the gear alone. A confirmed window restores the gear when SAVED is valid and either d > 0 or
   ``R >= PREC``. The gear then takes the value of SAVED, the gear run returns to zero, SAVED becomes
   invalid, PREC is set to R, KREF to k and its count to zero, and the window restarts the residue watch unless it
   is a growth window there.

A deficit hold holds all three loops in the window, so none of their updates is applied, and it sets hold bits 6 to 8
of DIAG_CAUSE (Section 10.1). The window is accepted, not rejected, and the saturation run is left alone. A rollback
and a carried-out host load make PREC, SAVED and LAST invalid after the window's own steps, and the first ready window
after them sets PREC and KREF again at step 2. A change of any STEP field makes SAVED invalid when it returns the gear
to zero (Section 8.1). FREEZE, the loop enables and the other settings leave the state of the precision watch alone.

A converged loop knows its coefficients to the precision its residue has reached. A window whose residue lies far
above that precision, or whose derivative term is much weaker than the best seen recently, carries nothing the loop can
use at its step. Wideband noise after a tone, a weak tone and a tone near an interleaving spur whose bias the agreement
check lets through (Section 5.2) all give such windows, and they are held unless they confirm a real change of the
part. A real change leaves the residue vector of the next window where it was, within the precision reached, while the
estimates of wideband noise scatter by far more than that. A window that only points the same way as the last one is
therefore not enough to restore the gear. The first held window saves the gear, and further held windows that scatter
raise it, so that the estimator noise of the new input stays below the precision reached. While a gear is saved PREC
does not rise, so a long run of held windows cannot lift the precision to the level of the bad input, and a fall of
KREF leaves the saved gear alone. A confirmed change restores the saved gear and restarts PREC and KREF, and the loop
follows the change at its former step, also when the input returns with a residue that is not above the precision. A
growth that rises slowly out of the precision, whose windows point the same way with small deficits, is applied at the
gear in effect until a window is held.

.. rubric:: Residue watch

The residue watch keeps a reference residue REF with a valid flag, a good run, a growth run, a rise run, a gear run, a
gear, the snapshot residue SNAP_RES and the snapshot guard with its count. After reset they are zero, REF is invalid
and the guard is off. REF is unsigned with REF_FRAC fraction bits. Every watched window goes through the steps below in
order, after the precision watch. Every comparison uses REF as it stood before the window, and the gear and the gear
run are those that step 7 of the precision watch leaves. The last step rounds toward R, so a steady residue is reached
exactly.

1. If REF is invalid, REF is set to R and made valid, and the remaining steps are skipped.
2. The window is a jump when ``R > REF << GROWTH_SHIFT``. It is a growth window when it is a jump and the precision
   watch found it directed.
3. A window that restarts the residue watch (step 7 of the precision watch) or is a jump, and is not a growth window,
   sets REF to R, clears the good run, the growth run and the rise run, and skips the remaining steps. It leaves the
   gear and the gear run as the precision watch left them.
4. The window is a climb window when ``R > REF + (REF >> 3)`` and the direction product D of its residue vector with
   its previous vector (step 1 of the precision watch) is positive. A window without a previous vector is not a climb
   window. It is a rise window when it is a climb window with ``R > REF + (REF >> 1)``. A good window has
   ``R <= REF << 1`` and is not a climb window. While the snapshot guard is on, a good window must also have
   ``REF <= SNAP_RES << (REF_FRAC + 1)``. A good window adds one to the good run, and any other clears it. When the
   good run reaches SNAP_RUN, the store values in effect during the window are copied into the snapshot, SNAP_RES is
   set to REF as it stood before the window, rounded up to an integer,
   ``min((REF + 2^REF_FRAC - 1) >> REF_FRAC, 2^32 - 1)``, the guard turns off, SNAPSHOT is set and the good run
   restarts from zero.
5. A growth window adds one to the growth run, and any other window clears it. A rise window adds one to the rise run,
   and any other window clears it. When the growth run reaches ROLL_RUN or the rise run reaches ``ROLL_RUN << 1``, a
   rollback is ordered and both runs restart from zero. A growth window leaves the gear and the gear run alone.
6. A window that is not a growth window and has ``R >= REF`` adds one to the gear run. Other windows leave the gear
   run as it is, so the run counts such windows whether they are consecutive or not. When the gear run reaches
   ``GEAR_RUN << gear``, it restarts from zero, and the gear grows by one if ``SKEW_SHIFT + gear < SKEW_SHIFT_MAX``.
   Each gear therefore needs twice as many counted windows as the one below it.
7. REF is updated as ``REF = REF + ((R - REF + 2^REF_SHIFT - 1) >>> REF_SHIFT)`` when R > REF and as
   ``REF = REF + ((R - REF) >>> REF_SHIFT)`` otherwise, at full width.

A rollback turns the snapshot guard on and clears its count, a rollback during the guard included. While the guard is
on, every watched window that is not a climb window adds one to the count, a window that stops at step 1 or 3
included. The guard turns off after the steps of a watched window in which the count, after that window's own
addition, is at least ``8 << REF_SHIFT`` (32 at the reset value), so lowering REF_SHIFT ends a longer guard at the
next watched window. A rollback ordered by that window turns it on again with its count at zero. The guard also turns
off when a snapshot is taken, at a carried-out host load and at reset. The count is 19 bits wide. The comparison of
step 4 is made at full width, REF with its fraction bits against SNAP_RES shifted left by REF_FRAC + 1, 48 bits.
SNAP_RES is an unsigned 32-bit value that only a snapshot of step 4, a carried-out host load and reset write, the
last two with zero. A window that is not watched leaves the guard and its count alone, and so do FREEZE, the loop
enables and a change of any setting. No register shows the guard or SNAP_RES.

The supervisor also keeps a saturation run. A ready window that is not held by the deficit and whose skew update
saturates (Section 9.4) adds one to it, a decision that applies the skew update clears it, and other decisions leave
it alone. When it reaches ROLL_RUN, a rollback is ordered (Section 11) and the run restarts from zero. The decision
of that rollback sets ROLLBACK and not SATURATE, and SAT_CNT does not count. Followed growth that drives the skew
updates into saturation therefore ends at the edge of the skew range with a return to the latest snapshot. Input skews
that leave the skew range while no update saturates are not caught by this run. The saturation run is zero after reset,
a rollback and a carried-out host load.
A run reaches its limit when its count, after the window's own increment, is at least the limit, so lowering a limit
below a running count fires at the next counting window. After a rollback and a carried-out host load REF is
invalid and the good run, the growth run, the rise run, the gear run and the gear are zero. The gear and the gear
run also return to zero after reset and at a change of any STEP field (Section 8.1). The solver of a window uses the
gear left by the previous decision, after any such return to zero.

Only watched windows go through the residue watch. A rejected window, a window in which the skew loop fails the
agreement check, and a window under FREEZE, with SKEW_EN clear or with a host load pending change none of its values.
Neither does a ready window whose skew update would saturate, apart from the gear and the gear run that step 7 of the
precision watch sets. A window held by the deficit whose update would not saturate goes through the residue watch as
an applied window does, so REF follows the residue of the input while the precision watch holds the loop. A jump that
is not directed, such as a change from a clean tone to wideband input, restarts REF without dropping the gear.

A residue that grows by a steady factor r per applied window settles at ``(r - 1 + a) / a`` times REF, with
``a = 2^-REF_SHIFT``. At the reset values that stays below the growth factor for every r that the agreement check lets
through, so while every window is applied such growth makes no jump. It keeps RES above 1.5 times REF when r exceeds
``1 + a/2`` (1.125 at the reset values), so the rise run orders the rollback. Slower growth is treated as drift of the
part and followed, and orders no rollback by itself. It cannot be told apart from the slow residue creep of a tone near
an interleaving spur by RES and D alone, and a rollback on such a tone would return the gear to zero and move the
coefficients more than the tone does. Every window of a steady growth by r > 1 + a/8 (1.03 at the reset values) settles
more than REF/8 above REF and, with a consistent direction, is a climb window, so it completes no good run. Up to the
first rollback the snapshot therefore stays at the last coefficients before the growth rose out of the residue noise.
Growth that is still inside the noise can complete a good run. Note that climb windows count toward the gear run, so at
a small GEAR_RUN the gear rises during a slow growth and the loop follows it ever more slowly. The residue then grows
faster than the input, and the rise run or, at the edge of the skew range, the saturation run orders a rollback to that
snapshot.

The guard keeps the snapshot there after a rollback during growth that goes on. The rollback makes REF invalid, the
next watched window sets REF to its own residue, far above the level held with the snapshot, and the residue then
falls for several windows while the loop catches up with the grown skews. Without the guard those windows would
complete a good run and take a snapshot from within the growth. With the guard, they are good only once REF has come
down to twice SNAP_RES. SNAP_RES is REF at the snapshot, not the RES of one window, because the RES of one window
can lie far from that of its neighbours, and at M = 2 by more than a factor of four. A single low window moves REF
by at most ``2^-REF_SHIFT`` of its distance, and while the growth goes on the loop trails it by more than twice the
level it had before the growth. The factor of two also covers the power-of-two normalization of RES (Section 9.3),
which can halve or double RES between windows of equal skew error at slightly different input power. Climb windows
do not count toward the guard. Once the loop has caught up, the windows of a growth between the climb and the rise
thresholds, which orders no rollback by itself, are climb windows, so the guard stays on while that growth goes on.

A real change of the skews that ends, or a drift that the loop follows, brings REF back toward the level held with
the snapshot, and the next good run takes a snapshot. When the residue settles higher than before, for instance after
a shorter LOG2_L or on a noisier input, the guard turns off after ``8 << REF_SHIFT`` counted windows. By then less
than a thousandth of REF's distance from the residue at the rollback is left, and a fault that no longer orders
rollbacks is taken as the new state of the part. After reset or a carried-out host load SNAP_RES is zero, so a
rollback before the first snapshot holds the loaded or reset values for the whole guard. When every watched window
after the first one that follows the rollback is good, the next snapshot is taken within ``(8 << REF_SHIFT) +
SNAP_RUN`` watched windows of the rollback. Windows that are not watched do not count.

11 Decision order
=================

At the decision frame of every window the action is chosen in the order below. The first case that applies decides.

1. A host load is pending. The load of Section 9.6 is carried out or refused, the window's own update is discarded,
   and the pending request is cleared. LOAD_DONE or LOAD_REFUSED is set. A carried-out load also makes REF invalid,
   returns the gear to zero, clears the agreement history and SNAP_RES, turns the snapshot guard off and clears
   the precision watches (Sections 9.7 and 10.2).
2. FREEZE is set, or SKEW_EN, OFS_EN and GAIN_EN are all clear. No coefficient changes, and the snapshot guard and
   its count stay as they are. The agreement history and the offset and gain precision watch still take an accepted
   window (Section 9.7).
3. A rollback was ordered by this window, by the residue watch or the saturation run (Section 10.2). The snapshot is
   written to the store and the shadow bank. ROLLBACK is set. REF becomes invalid, the gear returns to zero, the
   agreement history and the precision watches are cleared and the snapshot guard turns on with its count at
   zero (Section 10.2). SNAP_RES keeps the residue of the restored snapshot.
4. The window was accepted. Each loop whose enable bit is set and whose hold bit is clear (Section 10.1) applies its
   update, subject to Section 9.4. A window held by the deficit (Section 10.2) therefore applies no update. A snapshot
   ordered by this window copies the store before the update.
5. Otherwise nothing changes.

A host load is therefore the only thing that moves a coefficient while the loop is frozen. WIN_DONE is set at every
decision, WIN_REJECT for every rejected window, and HOLD for every window with a hold bit set.

12 Register map
===============

12.1 Access rules
-----------------

Registers are 32 bits at word addresses. Every access completes without wait states once the block is out of reset.
No APB output depends combinationally on an APB input. PREADY, PRDATA and PSLVERR come from flops. The response of an
access is sampled at the end of every clock in which PSEL is high, PREADY is low and the block is out of reset, and
PREADY is high in the following clock, in which the access completes. A read therefore returns the state at the end of
its setup clock. A write takes effect at the end of its completing clock, and its PSLVERR is judged in its setup clock
on the register values of that clock. PRDATA is zero in the completing clock of a write and of an access with PSLVERR.
PSLVERR is raised, and the access has no effect, for an address that is not listed or is not word aligned, for an
entry index m >= M in the coefficient arrays, for a write to a read-only register and for a write whose value is
illegal for a field. Bytes with PSTRB low keep their value, and legality is judged on the merged word. In STATUS and
CMD a byte with PSTRB low clears no bit and issues no command. Reserved bits read zero and ignore writes. A read of a
write-only register returns zero.

12.2 Registers
--------------

The table below lists every register. RW1C bits are cleared by writing one. Arrays have one word per sub-ADC m at
``base + 4m``. Signed fields are sign-extended to 32 bits on read, and a write to a signed field must hold the
sign-extension of its width or it is illegal.

======  ================  ======  ==========================================================================
Offset  Name              Access  Fields
======  ================  ======  ==========================================================================
0x000   ID                RO      [31:16] 0x534B, [15:8] M, [7:0] N
0x004   CTRL              RW      [0] SKEW_EN, [1] OFS_EN, [2] GAIN_EN, [3] INTV_EN, [4] FREEZE
0x008   CMD               WO      [0] LOAD requests a host load, [1] CLEAR clears every counter
0x00C   WINDOW            RW      [4:0] LOG2_L
0x010   INTV              RW      [4:0] LOG2_PERIOD, [31:16] PHASE
0x014   STEP              RW      [3:0] SKEW_SHIFT, [11:8] SKEW_SHIFT_MAX, [19:16] OFS_SHIFT,
                                  [27:24] GAIN_SHIFT
0x018   REJECT            RW      [5:0] PWR_MIN_EXP, [13:8] DEXP_MIN, [21:16] DEXP_MAX
0x01C   CLIP_MAX          RW      [16:0] CLIP_MAX
0x020   SUPV              RW      [3:0] REF_SHIFT, [11:8] SNAP_RUN, [19:16] ROLL_RUN, [26:24] GROWTH_SHIFT,
                                  [31:28] GEAR_RUN
0x024   AGREE             RW      [3:0] AGREE_SHIFT, [7:4] HOLD_LIMIT
0x040   STATUS            RW1C    Sticky event bits, Section 13
0x044   IRQ_EN            RW      Interrupt enables, same bit positions as STATUS
0x048   STATE             RO      [0] LOCKED, [1] LOAD_PENDING, [2] BANK, bank bit of the frame whose
                                  nominal clock is the read's setup clock, [3] ROT_FAULT, [7:4] ROT,
                                  rotation of the frame whose nominal clock is the read's setup clock,
                                  0 before lock, [11:8] GEAR as left by the last decision
0x04C   WINDOW_CNT        RO      Decisions since reset or CMD.CLEAR
0x050   MISSING_CNT       RO      Missing words
0x054   ET_ERR_CNT        RO      Frames with an early-termination error
0x058   ROT_ERR_CNT       RO      Frames with a rotation error
0x05C   OVERFLOW_CNT      RO      Frames discarded at the output
0x060   REJECT_CNT        RO      Rejected windows
0x064   SAT_CNT           RO      Updates held by saturation
0x068   ROLLBACK_CNT      RO      Rollbacks
0x06C   REFUSED_CNT       RO      Refused host loads
0x070   DIAG_DERIV        RO      Last window: [5:0] k, [8] S > 0
0x074   DIAG_RESIDUE      RO      Last window: RES
0x078   DIAG_CAUSE        RO      Last window: [5:0] reject causes, [8:6] hold causes, Section 10.1
0x07C   DIAG_POWER        RO      Last window: [5:0] EP in two's complement, [31:6] zero
0x100   STAGE_SKEW[m]     RW      Staged skew, signed 22 bits
0x140   STAGE_OFS[m]      RW      Staged offset, signed 16 bits
0x180   STAGE_GAIN[m]     RW      Staged gain, signed 16 bits
0x200   ACT_SKEW[m]       RO      Skew of the active bank, signed 22 bits
0x240   ACT_SKEW2[m]      RO      tau2 of the active bank, unsigned 16 bits
0x280   ACT_OFS[m]        RO      Offset of the active bank, signed 16 bits
0x2C0   ACT_GAIN[m]       RO      Gain of the active bank, signed 16 bits
0x300   SNAP_SKEW[m]      RO      Snapshot skew, signed 22 bits
0x340   SNAP_OFS[m]       RO      Snapshot offset as a bank takes it, signed 16 bits
0x380   SNAP_GAIN[m]      RO      Snapshot gain as a bank takes it, signed 16 bits
0x3C0   ACT_SKEW3[m]      RO      tau3 of the active bank, signed 17 bits. Listed only where THIRD_ORDER = 1
======  ================  ======  ==========================================================================

12.3 Field values
-----------------

The table below gives the reset value and legal range of every configuration field. A write with any field outside its
range is illegal. ``LM`` is clog2(M).

==============  =============  ===========================================================
Field           Reset          Legal values
==============  =============  ===========================================================
SKEW_EN         1              0, 1
OFS_EN          1              0, 1
GAIN_EN         1              0, 1
INTV_EN         1              0, 1
FREEZE          0              0, 1
LOG2_L          13             10 to 16, and LOG2_L >= LOG2_PERIOD + LM
LOG2_PERIOD     13 - LM        2 to LOG2_L - LM
PHASE           0              0 to 2^LOG2_PERIOD - 1
SKEW_SHIFT      1              1 to 15
SKEW_SHIFT_MAX  12             SKEW_SHIFT to 15
OFS_SHIFT       2              1 to 15
GAIN_SHIFT      2              1 to 15
PWR_MIN_EXP     2N - 14        0 to 63
DEXP_MIN        8              0 to 63
DEXP_MAX        63             DEXP_MIN to 63
CLIP_MAX        64             0 to 2^17 - 1
REF_SHIFT       2              0 to 15
SNAP_RUN        4              1 to 15
ROLL_RUN        3              1 to 15
GROWTH_SHIFT    2              1 to 7
GEAR_RUN        1              1 to 15
AGREE_SHIFT     1              0 to 15
HOLD_LIMIT      2              0 to 15
IRQ_EN bits     0              0, 1
==============  =============  ===========================================================

Every other field of the map, except those of ID, reads zero after reset.

The loop analysis of the IEICE letter, Section 3, sets the skew step. The correlation gain is negative and the loop is
stable while the product of the step and the normalized gain stays below 2. The normalized gain after the power-of-two
ceilings and the Mitchell products lies between about 0.7 and 1.8, so a skew step of 1 (SKEW_SHIFT = 0) is illegal.

12.4 Effect of writes
---------------------

The window settings listed in Section 8.1 take effect when they are next sampled. The registers read back what was last
written, not what is in effect. CMD.LOAD sets LOAD_PENDING, which stays set until the decision that takes the load. A
LOAD whose access phase ends while a load is pending has no further effect, except in the clock of a decision frame,
where the pending load is taken and the new LOAD leaves LOAD_PENDING set for the next decision. CMD.CLEAR zeroes every
counter at the end of the access. A counter event in the same clock is counted after the clear. The interrupt enables
and the status bits act at once.

13 Errors, status and interrupt
===============================

Every error sets a sticky STATUS bit. The table below lists the bits, what sets them and the action that goes with the
event. Counters saturate at 2^32 - 1.

===  ============  =====================================================  ===============================================
Bit  Name          Set by                                                 Action
===  ============  =====================================================  ===============================================
0    LOCK_TIMEOUT  No lane 0 word within 1024 clocks after reset          Capture keeps waiting
1    MISSING       A missing lane word                                    Zero substituted, frame bad, MISSING_CNT
2    ET_ERR        Early-termination error in a frame                     Sample used as flagged, frame bad, ET_ERR_CNT
3    ROT_ERR       Rotation error in a frame                              Rotation fault latched until reset, ROT_ERR_CNT
4    OVERFLOW      Frame discarded while TREADY was low                   Pending beat held, OVERFLOW_CNT
5    WIN_DONE      Every decision                                         WINDOW_CNT
6    WIN_REJECT    A rejected window                                      No loop moves, REJECT_CNT
7    SATURATE      An update held by saturation                           Store unchanged, SAT_CNT
8    LOAD_DONE     A host load carried out                                Store, snapshot and shadow bank loaded
9    LOAD_REFUSED  A host load refused by the rules of Section 9.6        Nothing changes, REFUSED_CNT
10   ROLLBACK      A rollback                                             Snapshot restored, ROLLBACK_CNT
11   SNAPSHOT      A snapshot taken                                       Snapshot updated
12   HOLD          A hold bit of DIAG_CAUSE set (Section 10.1)            That loop keeps its coefficients
===  ============  =====================================================  ===============================================

A STATUS bit and its counter show an event at most 8 clocks after the clock of the lane word, frame, beat or decision
that caused it. DIAG_DERIV, DIAG_RESIDUE, DIAG_CAUSE, DIAG_POWER, STATE.GEAR and the SNAP arrays show the values of a
decision at most 8 clocks after the clock of its decision frame. A read within that time may or may not see the event
or the values, and tests read later. ``skw_irq_o`` follows the STATUS and IRQ_EN registers within one clock.

``skw_irq_o`` is high while any STATUS bit is set whose IRQ_EN bit is set. When an event and a write-one-to-clear of
its bit fall in the same clock, the bit stays set.

14 Reset
========

The block has one reset, ``rst_ni``. It is asserted asynchronously and released through a two-stage synchronizer. While
it is asserted and until the second rising edge at which ``rst_ni`` is sampled high, PREADY, TVALID, the skip request
and the interrupt are low and the lane inputs are ignored. The first clock after that edge is the first clock out of
reset. An APB access whose setup phase falls in reset is extended with wait states. Its response is sampled at the end
of the first clock out of reset and it completes in the clock after, with the response of a block out of reset. An
access whose setup clock is the first clock out of reset completes without a wait state. Reset returns every register
to its reset value, both banks, the store and the snapshot to zero, the bank bit and the rotation to 0, the counters
to zero and the supervisor to its initial state, and capture relocks as in Section 4.2. Frame numbers, windows and the
stream restart from frame 0 of the new lock.

TDATA and TUSER are defined only while TVALID is high, and PRDATA and PSLVERR only in the clock in which an access
completes. Elsewhere they may carry any value, unknown values after power-up included.

15 Requests that meet
=====================

The table below gives the outcome wherever two requests can meet on one register or resource.

=============================================================  ============================================================
Case                                                           Outcome
=============================================================  ============================================================
Host load, rollback and commit at one decision                 The host load wins, as in Section 11
Host load while FREEZE is set                                  Carried out or refused as in Section 9.6
Host load during the snapshot guard                            A carried-out load turns the guard off, Section 11
Rollback during the snapshot guard                             The guard restarts with its count at zero
Guard count at its limit in a window that orders a rollback    The rollback wins, the guard stays on with its count at zero
LOAD written in the clock of the decision frame                Taken at the next decision
Staging written in the clock of the decision frame or later    Kept for the next load
Window setting written in its sampling clock                   Seen at the next sampling
ACT read whose setup clock is the swap clock or later          Returns the new bank
ACT read whose setup clock is before the swap clock            Returns the old bank
STATUS event and write-one-to-clear of that bit in one clock   The bit stays set
Counter event and CMD.CLEAR in one clock                       The counter holds the events of that clock
Write of LOG2_L or LOG2_PERIOD that breaks M*PERIOD <= L       PSLVERR, no effect
=============================================================  ============================================================
