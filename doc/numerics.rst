Numerics
========

Massa-SVD computes the Gram matrix exactly in integers and everything after
it in FP32. Every FP32 operation of every stage is listed in the stage
listings (``doc/ops_*.rst``), and the RTL and the C reference model both
follow those listings bit for bit. This page gives the rules that every
operator obeys.

FP32 operators
--------------

Every operator is fully pipelined, accepts one operation per cycle and has
the fixed latency below. The latency is counted from the cycle in which the
operands are presented to the cycle in which the result is valid.

.. list-table::
   :header-rows: 1

   * - Operator
     - RTL module
     - Result
     - Latency (cycles)
   * - add, subtract
     - ``msv_fp_add``
     - a + b, or a - b
     - 2
   * - multiply
     - ``msv_fp_mul``
     - a × b
     - 2
   * - complex multiply-add
     - ``msv_fp_cmac``
     - acc + a × b, with the options below
     - 6
   * - divide
     - ``msv_fp_div``
     - a / b
     - 8
   * - reciprocal
     - ``msv_fp_recip``
     - 1 / a
     - 8
   * - square root
     - ``msv_fp_sqrt``
     - √a
     - 8
   * - integer to FP32
     - ``msv_fp_i2f``
     - signed 40-bit integer to FP32
     - 2
   * - FP32 to scaled int16
     - ``msv_fp_f2i16``
     - a × 2^s to a signed 16-bit integer
     - 2

Rounding and special values
---------------------------

Every result is rounded to nearest, ties to even, as IEEE 754 defines for
binary32. The divide, reciprocal and square root are correctly rounded, not
approximations. The following rules apply on top of IEEE 754.

* A subnormal input is read as a zero of the same sign.
* A result is flushed to a zero of the same sign when it is tiny, that is when
  its magnitude after rounding to 24 significant bits with an unbounded
  exponent is below 2^-126. This is the after-rounding tininess of IEEE 754
  with the result replaced by zero, which is also what an x86 SSE unit gives
  with FTZ and DAZ set.
* Every NaN result is the canonical quiet NaN ``0x7fc00000``. Input NaNs are
  not propagated with their payload.
* Overflow gives an infinity of the right sign. Division of a non-zero
  number by zero gives an infinity, and 1/±0 gives ±infinity.
* Invalid operations (∞ - ∞, 0 × ∞, 0/0, ∞/∞, the square root of a number
  below zero) give the canonical NaN. The square root of -0 is -0.
* An exact zero sum is +0, except that (-0) + (-0) is -0.

The compute stages never produce a NaN or an infinity from an in-range job,
because every divide and reciprocal in the listings has a guarded operand.
The rules above still fix the result, so that the model and the RTL agree on
any input.

Complex multiply-add
--------------------

``msv_fp_cmac`` computes ``y = acc ± a × b'`` where ``b'`` is ``b`` or its
conjugate. Each real multiply and each add is rounded on its own, in this
order:

.. code-block:: text

   b'    = conj_b ? (b.re, -b.im) : b
   p_rr  = a.re * b'.re          (rounded)
   p_ii  = a.im * b'.im          (rounded)
   p_ri  = a.re * b'.im          (rounded)
   p_ir  = a.im * b'.re          (rounded)
   s_re  = p_rr - p_ii           (rounded)
   s_im  = p_ri + p_ir           (rounded)
   y.re  = sub ? acc.re - s_re : acc.re + s_re   (rounded)
   y.im  = sub ? acc.im - s_im : acc.im + s_im   (rounded)

Negating ``b.im`` is exact. The stage listings write this operation as
``cmac(acc, a, b, conj_b, sub)``. A plain complex product is written
``cmul(a, b, conj_b)`` and is ``cmac`` with ``acc = +0`` and ``sub = 0``, so
that a product of -0 becomes +0.

Conversions
-----------

``msv_fp_i2f`` converts a signed 40-bit integer to FP32 with round to
nearest even. Every Gram entry goes through it once.

``msv_fp_f2i16`` computes ``a × 2^s`` for a signed shift ``s`` from -128 to
127, rounds it to an integer with round to nearest even and saturates it to
the range -32768 to 32767. A NaN gives 0. It is used only for the int16
format of the U export.
