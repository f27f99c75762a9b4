IMDCT test program
==================

The IMDCT program is the application test of the FP32 and Q31 datapaths. It
computes the 36-point IMDCT of the MP3 hybrid filter bank with normal, start,
stop and short windows and overlap-add, for 4 granules of 32 subbands. The
transform, the windows, the overlap-add and the sign inversion of odd samples
in odd subbands follow "Evaluation of Precision Necessary for MP3 Decoder
IMDCT Processing", sections 4.1 to 4.3.

Program
-------

The program vectorizes across subbands. At SEW 32 a PV-A register holds 16
subbands, so the 32 subbands run as two halves of 16. The overlap state of a
half (18 lines) stays in v14 to v31 from one granule to the next and is never
stored.

- Spectral line k of 16 subbands is one strided load with a stride of 72 bytes
  (18 lines of 4 bytes). Outputs go back the same way.
- Only the long IDCT rows 9 to 26 and the short rows 3 to 8 are computed. The
  other rows follow from MID[i] = -MID[17-i] and MID[18+i] = MID[35-i] for the
  long transform, and x[i] = -x[5-i] and x[6+i] = x[11-i] for the short one.
  Rows 0 to 8 are made from rows 9 to 16 by vrgatherei16 over register pairs
  at LMUL 2, which swaps the two rows of a pair, followed by a negation.
- Every subband can have its own block type. Each window is applied under a
  mask of the subbands that use it, and the short-window sums are added under
  the short mask. The odd-sample sign inversion is a masked negation.
- The FP32 version uses vfmacc.vf with scalar coefficients. The Q31 version
  takes 4 guard bits with vssra.vi on every input (vxrm round-to-nearest-up),
  multiplies with vsmul.vx, accumulates with vsadd.vv and restores the scale
  with four saturating doublings before each store.
- At the end the program fails if any trap was taken.

``dv/imdct/imdct.py`` writes both programs, with their coefficient tables and
input, into ``dv/tests/cases/imdct_fp32.S`` and ``imdct_q31.S``. The input is
uniform random spectra with random block types per subband, with every block
type present in each half of every granule, scaled so that the largest output
is 0.95.

Accuracy
--------

The reference is a NumPy float64 evaluation of the same equations, without
the symmetries. The measure is the RMS error over all outputs, with
amplitudes in -1 to +1, as defined in section 3 (equation 1) of the same
document. The limit is 8.810e-06, the "Fully Compliant" bound of its Table 1.

=================  ==========================  =====================
program            RMS error (Spike, model)    make target
=================  ==========================  =====================
``imdct_fp32``     2.29e-08                    ``make test-imdct``
``imdct_q31``      1.02e-08                    ``make test-imdct``
=================  ==========================  =====================

``make test-imdct`` checks that the committed programs match the generator,
runs each on Spike and on the reference model, and fails when either result
is above the limit. On the RTL the programs run through
``dv/tests/cases/top_imdct.list``, where the harness compares every register
and memory byte with the reference model.
