#pragma once

#include <cstdint>
#include <unordered_map>
#include <unordered_set>
#include <vector>

namespace gcr {

constexpr uint64_t kPageBytes = 4096;
constexpr uint64_t kPaMask = (1ull << 56) - 1;
// the response port and the fault queue carry the whole 64-bit GPA
constexpr uint64_t kGpaMask = ~0ull;

// axi response codes
constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

// one value that a walker read of an address may return
struct ReadValue {
  int resp = kRespOkay;
  uint64_t data = 0;
  // admissible only for a translation cached below 64 KiB: a NAPOT value that
  // an address fence of another page of its range retired for 64 KiB entries
  bool small_only = false;
  bool bus_error() const { return resp != kRespOkay; }
  bool operator==(const ReadValue& other) const {
    return resp == other.resp && data == other.data;
  }
};

class MemoryView {
 public:
  virtual ~MemoryView() = default;
  virtual void admissible(uint64_t address, std::vector<ReadValue>& values) const = 0;
  // as admissible, but a view may leave out a word none of whose values has N set
  virtual void admissible_napot(uint64_t address, std::vector<ReadValue>& values) const {
    admissible(address, values);
  }
};

// one value held by a word from a cycle on, with the scope of the table
// change that wrote it (scope -1 for the initial value)
struct WordVersion {
  uint64_t time = 0;
  ReadValue value;
  int scope = -1;
};

// sparse physical memory: table pages read as zero until written, and every
// other 8-byte word reads as its own address
class SparseMemory : public MemoryView {
 public:
  void claim_table_page(uint64_t page_number) { table_pages_.insert(page_number); }
  bool is_table_page(uint64_t page_number) const { return table_pages_.count(page_number) != 0; }

  ReadValue initial(uint64_t address) const {
    ReadValue value;
    value.data = is_table_page(address / kPageBytes) ? 0 : (address & ~7ull);
    return value;
  }

  ReadValue current(uint64_t address) const {
    auto it = words_.find(address & ~7ull);
    if (it == words_.end()) return initial(address);
    return it->second.back().value;
  }

  uint64_t read(uint64_t address) const { return current(address).data; }

  void write(uint64_t address, uint64_t data, uint64_t time = 0, int scope = -1) {
    ReadValue value = current(address);
    value.data = data;
    push(address, value, time, scope);
  }

  void set_error(uint64_t address, int resp, uint64_t time = 0, int scope = -1) {
    ReadValue value = current(address);
    value.resp = resp;
    push(address, value, time, scope);
  }

  const std::vector<WordVersion>* history(uint64_t address) const {
    auto it = words_.find(address & ~7ull);
    return it == words_.end() ? nullptr : &it->second;
  }

  void admissible(uint64_t address, std::vector<ReadValue>& values) const override {
    values.clear();
    values.push_back(current(address));
  }

  void admissible_napot(uint64_t address, std::vector<ReadValue>& values) const override {
    values.clear();
    if (ever_napot(address)) values.push_back(current(address));
  }

  // some value the word held has N (bit 63) set
  bool ever_napot(uint64_t address) const {
    auto it = words_.find(address & ~7ull);
    if (it == words_.end()) return initial(address).data >> 63;
    for (const WordVersion& version : it->second) {
      if (version.value.data >> 63) return true;
    }
    return false;
  }

  // forget the change history but keep every current value
  void flatten() {
    for (auto& entry : words_) {
      WordVersion last = entry.second.back();
      last.time = 0;
      last.scope = -1;
      entry.second.assign(1, last);
    }
  }

 private:
  void push(uint64_t address, const ReadValue& value, uint64_t time, int scope) {
    auto& versions = words_[address & ~7ull];
    if (versions.empty()) versions.push_back(WordVersion{0, initial(address), -1});
    versions.push_back(WordVersion{time, value, scope});
  }

  std::unordered_set<uint64_t> table_pages_;
  std::unordered_map<uint64_t, std::vector<WordVersion>> words_;
};

}  // namespace gcr
