Retry engine algorithm
======================

The retry engine adds the LLRs of several read passes of a page, cell by cell, with no arithmetic between cells. Each pass is scaled by the weight of its job before it is added to the slot's sum, and the sum leaves through an output gain that brings it back to the 5-bit range of the decoder's input. This chapter fixes every width, rounding and saturation, so that the bit-exact model and the RTL agree bit for bit. The jobs, slots and streams around it are specified in the "Retry engine interface specification".

Conventions
-----------

=====  ========================================  ===========  ================  =========
name   meaning                                   width        range             unit
=====  ========================================  ===========  ================  =========
L      input LLR of a cell                       5, signed    -16 to 15         input LSB
w      pass weight of the job                    6, unsigned  0 to 63           16 = 1.0
c      contribution of the pass                  8, signed    -126 to 118       half LSB
A      accumulation stored in the slot           9, signed    -256 to 255       half LSB
G      output gain of the job                    8, unsigned  0 to 255          128 = 1.0
O      output LLR                                5, signed    -16 to 15         input LSB
=====  ========================================  ===========  ================  =========

A positive LLR means bit 0, as in the read detector and the decoder. Two operations are used throughout, on integers:

==============  ====================================================================================
operation       definition
==============  ====================================================================================
R(x, s)         x / 2^s rounded half away from zero: (x + 2^(s-1) - (1 if x < 0 else 0)) >> s, with >> the arithmetic shift
sat_n(x)        x clipped to the n-bit two's-complement range, -2^(n-1) to 2^(n-1) - 1
==============  ====================================================================================

Rounding half away from zero treats both signs alike, so a sum of passes does not drift towards one bit. Some values of R(x, 3), that is x / 8:

======  =======  ======
x       x / 8    R(x, 3)
======  =======  ======
4       0.5      1
3       0.375    0
-3      -0.375   0
-4      -0.5     -1
12      1.5      2
-12     -1.5     -2
-20     -2.5     -3
======  =======  ======

Combining a pass
----------------

The contribution of a pass to a cell is

    c = R(w L, 3)

which is w L / 16 in units of half an input LSB. At unit weight c = 2 L exactly. With w at most 63 and L from -16 to 15, c runs from R(-1008, 3) = -126 to R(945, 3) = 118 and fits in 8 bits. For example, w = 24 (1.5) and L = -5 give c = -15, w = 20 (1.25) and L = -3 give R(-60, 3) = -8, and w = 8 (0.5) gives c = 1 for L = 1 and c = -1 for L = -1.

Each op then sets the cell's accumulation:

=======  ==========================  ==================================================
op       A                           note
=======  ==========================  ==================================================
START    sat_9(c)                    c always fits, so A = c
COMBINE  sat_9(A_old + c)            A_old is the slot's stored value
READOUT  A_old                       L and c are zero, and nothing is written
=======  ==========================  ==================================================

A pass at a weight of at most 16 adds at most 32 in magnitude, so eight such passes never saturate A. Saturation matters only for heavier weights or for more passes of LLRs at full scale. For example, passes of L = 15 at unit weight add 30 each and A reaches 240 after eight of them and 255 from the ninth. The pass count k goes on to 16 and stays there, and every COMBINE still adds with saturation.

Output
------

Every cell of a job that sends its page leaves as

    O = sat_5(R(A G, 8))

where the product A G runs from -65,280 to 65,025. For example, A = 18 at G = 43 gives R(774, 8) = 3, A = -6 at G = 64 gives -2, and A = 255 at G = 128 saturates to 15.

At w = 16 and G = 128 a START passes every LLR through exactly: c = 2 L, A = 2 L and O = R(256 L, 8) = L.

Note that a gain below 128 maps the smallest sums to zero. O is zero while \|A G\| is below 128, so at G = 43 any \|A\| up to 2 leaves as 0, and the decoder reads a zero as bit 0 with no reliability. The floating-point sum has no such band, and this band is where the engine loses most against it.

Pass statistics
---------------

Every job reports two statistics over the cells of its page, for firmware to weight the next pass and to decide when to stop retrying:

=====  ==========  ===================================================================================
name   width       definition
=====  ==========  ===================================================================================
FLIPS  15 bits     cells of a COMBINE with L and A_old both nonzero and of opposite signs
MAG    19 bits     the sum of \|L\| over the page's cells, \|-16\| counting as 16
=====  ==========  ===================================================================================

A START has no A_old and a READOUT has L = 0, so both report FLIPS = 0, and a READOUT reports MAG = 0. At most 24,576 cells give FLIPS up to 24,576 and MAG up to 393,216, so neither saturates.

Short pages and the last beat
-----------------------------

A page of CELLS cells fills B = ceil(CELLS / 12) beats. The lanes of the last beat past CELLS take L = 0 and A = 0 whatever the input carries, and leave as O = 0, so they add nothing to FLIPS or MAG and are stored as zero.

When a page ends early (see the interface specification), the missing cells are zero filled with L = 0. A zero-filled cell of a START stores A = 0, and one of a COMBINE keeps A_old, so it leaves as R(A_old G, 8). Zero-filled cells add nothing to FLIPS or MAG. The pass is discarded afterwards, but its output page and statistics are sent as computed.

An example
----------

One cell on three passes with L = 5, -3 and 7, each at unit weight, with the gain of each job set to 128 / k:

=========  ===  ===  =====  ===  ===  =====  ===  =====
job        L    c    A_old  A    G    A G    O    FLIPS
=========  ===  ===  =====  ===  ===  =====  ===  =====
START      5    10   \-     10   128  1,280  5    0
COMBINE    -3   -6   10     4    64   256    1    1
COMBINE    7    14   4      18   43   774    3    0
=========  ===  ===  =====  ===  ===  =====  ===  =====

The output after three passes is 3, the mean of the three LLRs, and the cell adds 5, 3 and 7 to the three jobs' MAG.

Choosing weights and gains
--------------------------

The weights and gains come from firmware and are set per job. The weight says how much a pass counts against the others. When all passes reach the engine as calibrated LLRs, with the same number of LSBs per natural-log unit, the plain sum is already the best combination and every pass takes w = 16. A pass whose LLRs were produced at another scale takes the ratio of scales as its weight. For example, a pass that the detector sent with twice the others' gain takes w = 8, and a pass known to be weaker than its LLRs claim can be weighted down the same way.

The gain brings the sum back to the range that the decoder's tables expect. With the sum of the slot's weights W (in units of 16), G = 128 / W makes O the weighted mean of the passes, on the scale of one pass:

=====================  ===============  ==================
passes in the slot     weights          G
=====================  ===============  ==================
1                      16               128
2                      16, 16           64
3                      16, 16, 16       43 (128 / 3 = 42.7)
4                      16, 16, 16, 16   32
2                      16, 8            85 (128 / 1.5 = 85.3)
=====================  ===============  ==================

A larger gain keeps more of the small sums away from the zero band, at the cost of saturating more of the large ones at 15 and -16.

Floating-point reference
------------------------

The floating-point reference adds the unquantized channel LLRs of the same passes with the same weights:

    Lambda_p = sum over passes i = 1 to p of (w_i / 16) lambda_i

with lambda_i = 2 y_i / sigma_i^2 the channel LLR of pass i, y_i the received value and sigma_i^2 the noise variance of the pass. It has no rounding, no saturation and no output gain, since a positive gain does not change a sign. Its hard decision is bit 1 where Lambda_p is negative and bit 0 otherwise. The engine's output O decides the same way, so a zero O decides bit 0, as in the decoder.

In the accuracy run (``make accuracy``) both see the same three passes of 100 pages of 23,814 cells at each of Es/N0 = 0, 1.5 and 3 dB, the engine as 5-bit LLRs and the reference as real numbers. Every pass has unit weight, and the engine's gains are 128, 64 and 43 after one, two and three passes. Their sign errors against the sent bits are counted after each pass, and after three passes the engine's must be at most 1.25 times the reference's.

Pass source
-----------

The tests draw their pages from a model of one read channel. The page's bits are uniform and independent, and cell value x = +1 stands for bit 0 and x = -1 for bit 1. Pass i receives

    y_i = x + n_i

with n_i white Gaussian noise of variance sigma_i^2 = 1 / (2 Es/N0), drawn anew for each pass. Es/N0 is the energy of one cell over the noise density, given in dB for each pass. For a page that carries a code of rate R, Eb/N0 = Es/N0 - 10 log10(R) dB.

The 5-bit LLRs for the engine are

    L_i = sat_5(round(s lambda_i))

rounded half away from zero, with one scale s for all passes of a page. s is 6 sigma_1^2 LSBs per natural-log unit, taken at the first pass's noise, so the first pass quantizes as L = sat_5(round(12 y)) and a noiseless cell gives L = 12 for x = +1 and -12 for x = -1. Three quarters of full scale leaves room above the noiseless level for the reliable cells, while the cells near zero, which decide the sign errors, get steps of 1/12 of the amplitude. Because one scale serves all passes, the LLRs of a stronger pass come out larger, and unit weights combine them as the reference does.

The bits and the noise come from fixed seeds. Each page has a seed, and its bits and the noise of each pass come from separate numpy streams spawned from it, so a pass does not change when more passes are drawn.
