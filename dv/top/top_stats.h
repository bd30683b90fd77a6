#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "dhk_model.h"
#include "top_probe.h"

namespace top {

// CHI-SQUARE HISTOGRAM
// Bin b has probability weight[b] / total under the uniform hypothesis.
class Histogram {
 public:
  Histogram() = default;

  // Residues mod q in `bins` bins of 26 or 27 values, bin = value * bins / q.
  static Histogram residues(int bins) {
    Histogram h;
    h.weight_.assign(size_t(bins), 0);
    for (int v = 0; v < dhk::Q; ++v) ++h.weight_[size_t(v * bins / dhk::Q)];
    h.total_weight_ = dhk::Q;
    h.count_.assign(size_t(bins), 0);
    h.bins_ = bins;
    h.mod_q_ = true;
    return h;
  }

  // Values of `bits` bits, one bin each.
  static Histogram words(int bits) {
    Histogram h;
    h.bins_ = 1 << bits;
    h.weight_.assign(size_t(h.bins_), 1);
    h.total_weight_ = h.bins_;
    h.count_.assign(size_t(h.bins_), 0);
    return h;
  }

  void add(uint32_t value) {
    int bin = mod_q_ ? int(value) * bins_ / dhk::Q : int(value);
    if (bin < 0 || bin >= bins_) {
      ++out_of_range_;
      return;
    }
    ++count_[size_t(bin)];
    ++samples_;
  }

  void add_nibbles(const std::vector<uint8_t>& bytes) {
    for (uint8_t byte : bytes) {
      add(byte & 0xF);
      add(byte >> 4);
    }
  }

  long samples() const { return samples_; }
  long out_of_range() const { return out_of_range_; }
  int bins() const { return bins_; }

  double min_expected() const {
    double low = 1e300;
    for (long w : weight_) low = std::min(low, double(samples_) * double(w) / double(total_weight_));
    return low;
  }

  double statistic() const {
    double sum = 0;
    for (size_t b = 0; b < count_.size(); ++b) {
      double expected = double(samples_) * double(weight_[b]) / double(total_weight_);
      double diff = double(count_[b]) - expected;
      sum += diff * diff / expected;
    }
    return sum;
  }

 private:
  int bins_ = 0;
  bool mod_q_ = false;
  std::vector<long> weight_;
  long total_weight_ = 1;
  std::vector<long> count_;
  long samples_ = 0;
  long out_of_range_ = 0;
};

}  // namespace top
