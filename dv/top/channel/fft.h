#pragma once
#include <complex>
#include <cstddef>
#include <vector>

namespace sbr {

using cplx = std::complex<double>;

// in-place radix-2 transform, size a power of two; inverse includes 1/n
void fft(std::vector<cplx> &data, bool inverse);
size_t next_pow2(size_t n);

}  // namespace sbr
