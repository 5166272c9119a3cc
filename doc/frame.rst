Frame format
============

The transmitter sends both polarizations in frames of 4,096 symbols that start together. Symbol
positions within a frame are numbered 0 to 4095 on each polarization.

.. list-table::
   :header-rows: 1

   * - Positions
     - Content
   * - 0 to 63
     - Training sequence (64 QPSK symbols, different on X and Y)
   * - 64, 96, ..., 4064
     - Pilots, one every 32 symbols (126 per polarization, pilot number k at position 64 + 32k)
   * - all other positions
     - Data (3,906 symbols per polarization)

Symbol maps
-----------

Both maps use Gray coding and unit average energy, so a change of modulation does not change the
equalizer's output scale. Bits are numbered in the order in which they appear on the LLR port.

QPSK carries two bits (b0, b1)::

    I = (1 - 2*b0) / sqrt(2)
    Q = (1 - 2*b1) / sqrt(2)

16QAM carries four bits (b0, b1, b2, b3)::

    I = (1 - 2*b0) * (3 - 2*b2) / sqrt(10)
    Q = (1 - 2*b1) * (3 - 2*b3) / sqrt(10)

Bits b0 and b1 give the sign of I and Q, and b2 and b3 select the inner (1) or outer (3) level. Inside
the receiver a unit-energy point has magnitude 512, so QPSK components are +-362 and 16QAM components
+-162 and +-486.

Known sequences
---------------

Training and pilot symbols are QPSK points whose bit pairs come from a 15-bit linear feedback shift
register with the polynomial x^15 + x^14 + 1. With state ``s[14:0]``, each step computes
``b = s[14] ^ s[13]``, shifts to ``s = {s[13:0], b}`` and outputs ``b``. Every sequence restarts from
its seed in every frame, and symbol n takes the bit pair (b0, b1) = (output 2n, output 2n + 1).

.. list-table::
   :header-rows: 1

   * - Sequence
     - Seed
     - Outputs used
   * - Training X
     - 0x6B35
     - 128 (symbols 0 to 63)
   * - Training Y
     - 0x1D2C
     - 128
   * - Pilots X
     - 0x1234
     - 252 (pilot k uses outputs 2k and 2k + 1)
   * - Pilots Y
     - 0x4321
     - 252

The amplitude of training and pilot symbols depends on the frame's modulation. In QPSK frames they
are ordinary QPSK points (components +-1/sqrt(2)). In 16QAM frames they are sent on the outer corners
of the 16QAM grid (components +-3/sqrt(10), 486 at the receiver's scale), so that a 16QAM phase
search has its minimum at the true phase on training and pilots as well as on data. The QPSK
amplitude on a 16QAM frame would sit at the radius of the (3, 1) points and fit them after a rotation
of +-26.6 degrees, which lets the phase search choose a wrong branch.

Frame number
------------

Each frame carries the transmitter's 16-bit frame number F, which advances by one per frame modulo
2^16. A check code protects it: CRC-8 with polynomial x^8 + x^2 + x + 1, initial value zero, no final
inversion, computed over F from bit 15 to bit 0. The 24-bit codeword c is F[15:0] followed by the CRC
from bit 7 to bit 0, so ``c[0] = F[15]`` and ``c[23] = crc[0]``.

Codeword bit ``c[k]`` is carried by pilot k (k = 0 to 23) on both polarizations: a one negates the
known pilot symbol (I and Q), a zero leaves it as is. Pilots 24 to 125 always carry their known
symbol. For example F = 0x0001 gives the CRC 0x07 and F = 0x1234 gives 0xF1. Once the receiver has read F, every pilot of every later frame is known.

Pulse shape
-----------

The transmitter's pulse is root-raised-cosine with a roll-off of 0.2 at 30.72 GBd. The ADCs sample
at two samples per symbol (61.44 GS/s nominal).
