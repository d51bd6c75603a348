#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

// field access on Verilator port values of any width

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline uint64_t get_bits(const T& value, unsigned low, unsigned width) {
  uint64_t word = (uint64_t)value >> low;
  return width >= 64 ? word : (word & ((1ull << width) - 1));
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
inline void put_bits(T& value, unsigned low, unsigned width, uint64_t field) {
  uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  uint64_t word = (uint64_t)value;
  word &= ~(mask << low);
  word |= (field & mask) << low;
  value = (T)word;
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& value, unsigned low, unsigned width) {
  uint64_t result = 0;
  unsigned done = 0;
  while (done < width) {
    unsigned position = low + done;
    unsigned shift = position % 32;
    unsigned take = 32 - shift;
    if (take > width - done) take = width - done;
    uint64_t part = ((uint64_t)value[position / 32] >> shift) & ((1ull << take) - 1);
    result |= part << done;
    done += take;
  }
  return result;
}

template <std::size_t N>
inline void put_bits(VlWide<N>& value, unsigned low, unsigned width, uint64_t field) {
  unsigned done = 0;
  while (done < width) {
    unsigned position = low + done;
    unsigned shift = position % 32;
    unsigned take = 32 - shift;
    if (take > width - done) take = width - done;
    uint32_t mask = (uint32_t)(((1ull << take) - 1) << shift);
    uint32_t part = (uint32_t)(((field >> done) & ((1ull << take) - 1)) << shift);
    value[position / 32] = (value[position / 32] & ~mask) | part;
    done += take;
  }
}
