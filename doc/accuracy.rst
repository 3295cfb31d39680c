Reconstruction accuracy
=======================

The filter pipeline is checked against a float64 non-iterative reconstruction
that uses the same quantized 16-bit weights. This is the validation method of
the TileCal ROD DSP optimal filtering paper of 2012 (section 3.1, validation
with the offline non-iterative algorithm). The float model forms u and v from
the weights, then tau = v / u, A_c = u (1 + k1 tau + k2 tau^2) and
E = A_c calib, all in physical units. The specification requires E within one
LSB (1/16 count) and tau within 0.1 ns of the float model over -25 to +25 ns,
for amplitudes above 50 ADC counts.

Measurement
-----------

``make accuracy`` runs ``test_filter_accuracy`` in
``dv/tests/test_filter_pipe.py`` and prints one line for each sample width,
correction and window. The test builds ``sch_filter_pipe`` at sample widths of
10, 11 and 12 bits with a maximum window of 9 and sends 3,000 pulses for each
window from 5 to 9. Every pulse is sent twice, once with the fitted parabolic
correction and once with k1 and k2 at zero, so that the amplitude path is also
measured on its own. The errors are computed from the records that the RTL
produces, and every record is also compared bit for bit with the exact integer
model. The same test runs in ``make test``.

A channel is counted when the float model gives a phase within ±25 ns and an
amplitude u above 50 counts.

=======================  ==========================================================
Test signal              Value
=======================  ==========================================================
Pulse shape              x^4 exp(4 (1 - x)) with x = 1 + t / 42.06 ns, FWHM 50 ns
Weights                  unit autocorrelation matrix, peak at sample floor(W / 2)
Correction               k1, k2 fitted to the amplitude bias over ±12.5 ns, or zero
Calibration constant     1.0
``AMP_MIN``              8 counts
Pedestal                 uniform, 20 to 80 counts
Noise                    white, 1.5 counts rms
Out-of-time pulses       up to 100 counts, probability 0.05 a crossing, ±4 crossings
Amplitude                half log-uniform from 40 counts to full scale, half
                         uniform over 0.5 to 1.05 of the range above the pedestal
Phase                    uniform, -32 to +32 ns
=======================  ==========================================================

Results
-------

The figures below are the largest errors over the five windows. The records
matched the exact model bit for bit in every row.

=====  ==========  ========  =================  ================  ==============
N      Correction  Channels  Energy error       Phase error       Within target
=====  ==========  ========  =================  ================  ==============
10     fitted      9,708     0.503 LSB          0.0020 ns         100 %
10     none        9,708     0.500 LSB          0.0020 ns         100 %
11     fitted      9,668     0.503 LSB          0.0020 ns         100 %
11     none        9,668     0.500 LSB          0.0020 ns         100 %
12     fitted      9,889     0.513 LSB          0.0020 ns         100 %
12     none        9,889     0.500 LSB          0.0020 ns         100 %
=====  ==========  ========  =================  ================  ==============

Both targets are met at every sample width and window. The phase error is the
rounding of tau to 2^-8 ns, and the energy error without the correction is the
rounding of E itself, so the amplitude path (u, the correction factor and A_c)
adds nothing measurable. This run covers design-review finding 10. The fitted
correction adds at most 0.013 LSB, at 12 bits, in channels of 2,400 to 2,900
counts with phases of 17 to 24 ns in magnitude, where the correction factor
changes fastest.

Calibration constants other than 1.0 were not measured.
