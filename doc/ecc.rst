Error correction code
=====================

Every 64-byte line is stored with 16 check bytes of a Reed-Solomon code,
RS(80,64) over GF(2^8). The field is built on the polynomial 0x11D with the
primitive element alpha = 2. The generator polynomial has the roots alpha^0 to
alpha^15 (first consecutive root 0)::

    g(x) = (x - alpha^0)(x - alpha^1) ... (x - alpha^15)

The code is systematic and is the RS(255,239) code shortened to 80 symbols, so
its minimum distance is 17. This is the convention of reedsolo with ``fcr=0``
and of galois with ``c=0``.

Byte and device layout
----------------------

Codeword byte i is the coefficient of x^(79-i). Bytes 0 to 63 are the data and
bytes 64 to 79 are the check bytes. Each x4 DRAM device holds eight symbols, so
a failed device is eight symbol errors.

.. list-table::
   :header-rows: 1

   * - Device
     - Codeword bytes
     - Bus field
   * - d = 0 to 7
     - 8d to 8d+7 (data bytes)
     - ``WDATA[64d+63:64d]``
   * - 8
     - 64 to 71 (check bytes 0 to 7)
     - ``WUSER[63:0]``
   * - 9
     - 72 to 79 (check bytes 8 to 15)
     - ``WUSER[127:64]``

Data byte i travels in ``WDATA[8i+7:8i]`` and check byte j in
``WUSER[8j+7:8j]``. Read data returns the same way on ``RDATA`` and ``RUSER``.

Remainder and syndromes
-----------------------

The read path computes the 16-byte remainder R. Byte j of R sits in bits
[8j+7:8j] and is the received check byte j XOR the check byte j recomputed
from the received data. R is the received polynomial modulo g(x), with byte j
as the coefficient of x^(15-j), so it is zero exactly when the line is a
codeword.

The syndromes are S_j = R(alpha^j) for j = 0 to 15. Because g(alpha^j) = 0,
this equals the received polynomial evaluated at alpha^j, and the syndromes are
all zero exactly when R is zero.

Poison marking
--------------

A poisoned line is written with its check bytes XORed with the mark P, which is
16 bytes of 0x5A (``HF_POISON_MARK``). Because the remainder is linear, such a
line reads back with R = P and is reported as poisoned without correction. The
poisoned word is not decodable in any layout, which the decode vectors confirm
for the normal layout and for every erased device. With a failed device that
returns garbage, R differs from P, the line goes to the corrector, and the
decode fails, so the line is still delivered poisoned. A scrub then rewrites
the line with the bytes it read, and while the device returns the same
garbage, later reads see R = P again.

Line layouts
------------

.. list-table::
   :header-rows: 1

   * - Layout
     - Placement
     - Fast check
     - Decoding
   * - NORMAL
     - group d on device d
     - R over 16 bytes
     - up to 8 symbol errors
   * - DEGRADED (device f failed)
     - group d on device d
     - R over 16 bytes
     - group f as 8 erasures plus up to 4 symbol errors
   * - SPARED (device f failed, line re-encoded)
     - group f on device 9, group 9 not stored
     - R bytes 0 to 7 (group 8 only)
     - group 9 as 8 erasures plus up to 4 symbol errors

The spared layout is the same codeword with group 9 dropped. The decoder
therefore sees a spared line as a degraded line whose erased device is 9.

Decoder
-------

Each subchannel has one decoder (``hf_corrector``). It receives every line
whose remainder is neither zero nor the poison marking, together with the
line layout. A NORMAL line is decoded for errors only. A DEGRADED line with
device f failed has group f as its eight erasures, and a SPARED line has
group 9 as its erasures, because the fast check has already moved the stored
group f back into place. The decoder returns the 64 data bytes, so the check
bytes that arrive with the line are not used.

Syndromes
~~~~~~~~~

The syndromes are a constant map of the remainder,
S_j = R(alpha^j) for j = 0 to 15, with remainder byte i weighted by
alpha^(j(15-i)).

Locator
~~~~~~~

The errata locator Lambda(x) is found with an inversion-free
Berlekamp-Massey algorithm. It keeps the locator Lambda, a correction
polynomial B, a scale gamma and the register length L. In erasure mode it
starts from the erasure locator of the erased group, the product of
(1 + X x) over its eight positions X = alpha^(79-i), with B equal to that
product, L = 8 and the first step r = 8. In normal mode it starts with
Lambda = B = 1, L = 0 and r = 0. With e the number of erasures (8 or 0),
each step r up to 15 computes::

    delta      = sum over i of Lambda_i * S_(r-i)
    Lambda_new = gamma * Lambda + delta * x * B
    if delta != 0 and 2L <= r + e:   B = Lambda,  gamma = delta,  L = r + 1 + e - L
    otherwise:                        B = x * B

Lambda is the locator of the C codec scaled by a nonzero constant, so it has
the same roots and gives the same error values. The hardware keeps 13
coefficients of Lambda and B (degree 12). This loses nothing on any line
that can decode, because L never decreases and a locator of degree above
12 fails anyway.

Evaluator and error values
~~~~~~~~~~~~~~~~~~~~~~~~~~

The evaluator is Omega(x) = S(x) Lambda(x) mod x^16. For a decodable line
its degree is below L, so coefficients 0 to 11 are formed. The Chien search
evaluates Lambda at X^-1 = alpha^(i-79) for every byte i from 0 to 79, with
its even and odd parts kept apart. Byte i is a root when the two parts are
equal. With first consecutive root 0 the Forney value
X Omega(X^-1) / Lambda'(X^-1) reduces to::

    e_i = Omega(X^-1) / Lambda_odd(X^-1)

and the inverse comes from a constant 256-entry table.

Failure rules and results
~~~~~~~~~~~~~~~~~~~~~~~~~

A decode fails when L exceeds 8 in normal mode or 12 in erasure mode, or
when the number of roots among the 80 positions differs from L. A failed
line is returned as received and is reported uncorrectable. A decoded line
is returned with every e_i added to its data bytes.

.. list-table::
   :header-rows: 1

   * - Result
     - Decoded line
     - Failed line
   * - Data
     - corrected data bytes
     - data as received
   * - Changed symbols per device
     - count of positions with a nonzero e_i, by physical device
     - 0
   * - Failed group only
     - every changed symbol lies in the erased group (never in normal mode)
     - 0

For the count, group g is device g, except in the SPARED layout with
failed device f, where group f is counted on device 9 and group 9 is counted
nowhere because it is not stored.

Reference codec
---------------

The C codec in ``dv/model/hf_rs.c`` is written from the definitions above and
is used by the testbench model.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``hf_rs_encode``
     - 16 check bytes of 64 data bytes
   * - ``hf_rs_remainder``
     - R of an 80-byte word, by long division by g(x)
   * - ``hf_rs_syndromes``, ``hf_rs_syndromes_from_remainder``
     - S_0 to S_15 from the word or from R
   * - ``hf_rs_decode``
     - 0 with the corrected word and the count of changed bytes, or -1 with
       the word unchanged; the erased device is -1 for NORMAL, f for
       DEGRADED and 9 for SPARED
   * - ``hf_rs_from_bus``, ``hf_rs_to_bus``
     - conversion between the codeword and the ``WDATA``/``WUSER`` byte order
   * - ``hf_rs_miscorrect_rate``, ``hf_rs_miscorrect_rate_two_devices``
     - miscorrection probability from theory (see below)

Vector files
------------

Three vector files in ``dv/tests/cases`` are produced by
``scripts/gen_ecc_vectors.py`` from a fixed seed. The script encodes every
codeword with both galois and reedsolo and stops if they disagree. Remainders
are found by polynomial division with galois, independently of the encoder.
Decode results come from both libraries, and again any disagreement stops the
script. Lines that begin with ``#`` are comments. Bus values are printed MSB
first, so data byte 0 is the last two hex digits of the ``WDATA`` field.

``ecc_vectors.txt`` holds one line per vector::

    <WDATA, 128 hex digits> <WUSER, 32 hex digits> <R, 32 hex digits>

.. list-table::
   :header-rows: 1

   * - Vectors
     - Count
     - Remainder
   * - all-zero and all-ones data
     - 2
     - zero
   * - one nonzero data byte at each position
     - 64
     - zero
   * - walking bit over the data
     - 512
     - zero
   * - random codewords
     - 200
     - zero
   * - poisoned codewords
     - 40
     - P
   * - one corrupted symbol at each position
     - 80
     - nonzero
   * - one garbled device, ten per device
     - 100
     - nonzero
   * - two garbled devices
     - 60
     - nonzero
   * - random corruption of 1 to 80 symbols
     - 60
     - nonzero

``ecc_decode_vectors.txt`` holds one line per decode::

    <received WDATA> <received WUSER> <erased device or -> <expected WDATA or FAIL> <expected WUSER or FAIL> [MISCORRECT]

.. list-table::
   :header-rows: 1

   * - Vectors
     - Count
     - Expected
   * - one garbled device, errors only, 30 per device
     - 300
     - corrected
   * - erased device with 0 to 4 further symbol errors, 30 per device
     - 300
     - corrected
   * - 9 to 16 symbol errors, two garbled devices, erased device with a
       second device or 5 to 8 further errors
     - 130
     - FAIL
   * - poisoned lines, normal and with each device erased
     - 33
     - FAIL
   * - words moved past the midpoint towards a neighbouring codeword,
       16 without and 20 with an erased device
     - 36
     - the neighbour, tagged MISCORRECT

A MISCORRECT line is satisfied either by a failed decode or by the recorded
codeword. Both are counted.

``corr_vectors.txt`` holds the corrector's inputs and outputs in every
layout, one line per vector::

    <layout N, D or S> <failed device> <data> <check bytes> <expected data or FAIL> <changed symbols per device, device 0 first> <failed group only>

A spared line carries group f as read from device 9, with a copy of it in
check bytes 8 to 15, as the fast check hands it on.

.. list-table::
   :header-rows: 1

   * - Vectors
     - Count
     - Expected
   * - NORMAL, one garbled device, ten per device
     - 100
     - corrected
   * - NORMAL, 1 to 8 symbol errors
     - 30
     - corrected
   * - NORMAL, two garbled devices, or 9 to 16 symbol errors
     - 50
     - FAIL
   * - NORMAL, words moved towards a neighbouring codeword
     - 10
     - the neighbour
   * - DEGRADED, each failed device with 0 to 4 further symbol errors
     - 100
     - corrected
   * - DEGRADED, each failed device and a second garbled device
     - 30
     - FAIL
   * - SPARED, each failed device with 1 to 4 further symbol errors
     - 80
     - corrected
   * - SPARED, each failed device and a second garbled device
     - 20
     - FAIL

``make test-ecc`` runs the encoder and the fast check against
``ecc_vectors.txt``, ``make test-rs`` runs the C codec against all three
files, and ``make test-corr`` runs the corrector against
``corr_vectors.txt`` (see the verification guide, Corrector).

To regenerate the files after a change to the script, run::

    make ecc-vectors

This needs galois and reedsolo (``pip install galois reedsolo``). The tests
read only the committed files, so you do not need the Python packages to run
them.

Miscorrection rate
------------------

When garbage reaches more devices than the decoder can handle, the line is
either detected as uncorrectable or decoded to a wrong codeword. With e erased
devices the decoder has r = 16 - 8e check symbols left, corrects t = r/2 errors
over n = 80 - 8e positions and is a bounded-distance decoder. Uniform garbage on
exactly r symbols of other devices gives a uniform syndrome, because any 16
columns of the parity-check matrix are independent. The probability of a wrong
codeword is then::

    P = (V(n, t) - V(r, t)) / 256^r,   V(m, t) = sum over i = 0..t of C(m, i) 255^i

The second term removes the garbage patterns that happen to be correctable.

.. list-table::
   :header-rows: 1

   * - Case
     - Theory
     - C codec, 500,000 trials (``make test-rs``)
   * - two garbled devices, NORMAL (n = 80, t = 8)
     - 1.52e-9
     - 0 miscorrections (0.0008 expected)
   * - one erased device and one more garbled device (n = 72, t = 4)
     - 2.36e-4
     - 114 miscorrections, 2.28e-4 (117.9 expected)

A measured count is accepted when both Poisson tail probabilities of the
theory are above 1e-6. Note that the normal-layout figure is far below what any
simulation can observe, so only the degraded case tests the formula. The
corrector's own counts over the same number of lines are given in the
verification guide (Corrector).

Running the test
----------------

You run the codec test with::

    make test-rs

It builds ``$(BUILD)/rs/rs_test`` with gcc at ``-O2``, checks every vector,
decodes 20,000 random single-device patterns, 5,000 patterns of up to eight
scattered symbol errors and 500 patterns for every erased device with each of 0
to 4 further errors, and prints the theoretical and measured miscorrection
rates above. It ends with a line of the form ``rs: N passed, 0 failed`` and
exits nonzero on any failure.
