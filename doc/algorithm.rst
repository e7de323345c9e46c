Decoding algorithm
==================

Tsurugi-TPC runs the Chase-Pyndiah turbo decoder of Aitsab and Pyndiah, "Performance of Reed-Solomon Block Turbo Code" (sections III to V), in fixed point. This chapter fixes every width, rounding, saturation and tie rule. The RTL and the bit-exact reference model both follow it, and where they disagree this chapter decides.

Code
----

Symbols are elements of GF(2^6) with primitive polynomial x^6 + x + 1 and alpha = x. A symbol value is its polynomial-basis bit vector, so bit b of the symbol is the coefficient of alpha^b.

Every row and every column of an n x n frame is a codeword of the same shortened Reed-Solomon code with n - k = r parity symbols and generator roots alpha^1 to alpha^r.

========  ===========  ==================
r         t = (r-1)/2  k at n = 63
========  ===========  ==================
3         1            60
5         2            58
7         3            56
========  ===========  ==================

Symbol j of a word (j = 0 to n-1) has degree m = n-1-j, so the word is c(x) = sum of c_j x^(n-1-j) and the first symbol received is the highest degree. Symbols 0 to k-1 carry information and k to n-1 parity. Degrees n to 62 form the shortened region and always hold zero. A row word is row i read along j, and a column word is column j read along i.

Soft values
-----------

=====================  ==============================  ===========
value                  format                          range
=====================  ==============================  ===========
channel sample R       5-bit two's complement          -16 to 15
soft input R_in        6-bit two's complement          -31 to 31
extrinsic W            6-bit two's complement          -31 to 31
reliability \|R_in\|   5-bit unsigned                  0 to 31
alpha entry a          4-bit unsigned, weight a/16     0 to 15
beta entry             5-bit unsigned                  0 to 31
metric                 10-bit unsigned                 0 to 1023
=====================  ==============================  ===========

A positive value decides bit 0 and a negative value decides bit 1. A zero value decides 0 with reliability 0. The decision sign d of a bit is +1 for a decided 0 and -1 for a decided 1.

sat(x) clamps x to the range -31 to 31. Note that -32 never occurs in R_in or W.

Soft input
----------

Half-iterations are numbered h = 1, 2, and so on up to the job's cap. Odd h decodes rows and even h decodes columns. The alpha and beta tables each have 16 entries, and half-iteration h uses entry h-1 of both.

In half-iteration h every bit gets

    R_in = sat(R + floor((ALPHA[h-1] * W + 8) / 16))

where W is that bit's extrinsic value written in half-iteration h-1. In the first half-iteration W is 0, so R_in = R and ALPHA[0] has no effect. The product and the sum are exact before the floor and the clamp.

Component decoding
------------------

Each word is decoded from its n x 6 values of R_in. We write y for the hard decision of every bit and Y0 for the word of hard decisions.

Base syndromes. S_i = Y0(alpha^i) for i = 1 to r.

Least reliable bits. The bits of the word are ordered by the key (\|R_in\|, 6j + b), smallest first, so equal reliabilities go to the bit that comes earlier in the stream. The first p bits in this order are LRB_0 to LRB_(p-1), with LRB_0 the least reliable.

Reliable-word bypass. When the job enables the bypass, every base syndrome is zero and \|R_in\| of LRB_0 is at least the job's threshold, the word is bypassed. Its decision is Y0, every bit gets W = BETA[h-1] * d, no candidate is formed and the word does not count as failed.

Test patterns. Pattern l, for l = 0 to 2^p - 1, flips LRB_q for every bit q set in l. Z_l is Y0 with those bits flipped, and its syndromes are the base syndromes plus the flipped bits' contributions. A flipped bit b of symbol j contributes alpha^b alpha^(i (n-1-j)) to S_i.

Algebraic decoding of a pattern. With S_1 to S_r the syndromes of Z_l:

1. For v from t down to 1, M_v is the v x v matrix with entry (a, c) equal to S_(a+c+1), for a and c from 0 to v-1. The locator degree v is the largest v whose M_v is nonsingular. If none is, v = 0.
2. For v > 0 the locator Lambda(x) = 1 + L_1 x + ... + L_v x^v solves S_j = L_1 S_(j-1) + ... + L_v S_(j-v) for j = v+1 to 2v.
3. The pattern is valid only if that identity holds for every j from v+1 to r. For v = 0 it is valid only if every S_i is zero.
4. Degree m, for m = 0 to 62, is a root when Lambda(alpha^-m) = 0. The pattern is valid only if the number of roots equals v and every root lies below n.
5. The error values e_1 to e_v at the root degrees m_1 to m_v are the unique solution of sum over u of e_u alpha^(i m_u) = S_i for i = 1 to v (Forney's values). The candidate C_l is Z_l with e_u added to the symbol of degree m_u.

A valid candidate has zero syndromes for every i from 1 to r.

Metric. The metric of a valid candidate is the sum of \|R_in\| over the bits where C_l differs from Y0. Those are the flipped bits and the corrected bits, taken as an exclusive-or, so a bit that is both flipped and corrected back adds nothing.

Decision. The best candidate is the valid candidate with the least metric, and among equal metrics the one with the lowest pattern index. Its codeword is the decision D. If no pattern is valid, D = Y0 and the word counts as failed.

Soft output. For every bit of the word, with d the decision sign of D at that bit:

- the competitor metric is the least metric among the valid candidates whose bit differs from D's bit,
- r' = (competitor metric - best metric) * d when a competitor exists, and r' = BETA[h-1] * d when none does or the word failed,
- W = sat(r' - R_in).

The difference of metrics is the paper's (M_c - M_d) / 4, because the squared Euclidean distances of two +/-1 words to R_in differ by four times their correlation discrepancies.

Half-iterations and stopping
----------------------------

After half-iteration h the decision array holds D of every word of that half-iteration. The frame has converged at h when no word of h failed and every row and every column of the decision array has zero syndromes for i = 1 to r. With early stop enabled the frame ends at the first h at which it has converged. Otherwise it runs to the cap, and its status reports whether it converged at the cap.

The status counts the failed words of the final half-iteration. The output carries the information symbols of the final decision array, rows 0 to k-1 and columns 0 to k-1.
