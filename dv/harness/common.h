// =============================================================================
// common.h : shared types, random numbers and failure reporting
// =============================================================================
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace stv {

// =============================================================================
// Geometry (stv_pkg), checked against the SystemVerilog layout at start-up
// =============================================================================
constexpr int kPaddrBits = 44;
constexpr int kOffsetBits = 6;
constexpr int kLineAddrBits = kPaddrBits - kOffsetBits;
constexpr int kLineBytes = 64;
constexpr int kLineWords = 8;
constexpr int kLoadIdBits = 6;
constexpr int kFabIdBits = 6;
constexpr int kSnoopIdBits = 6;
constexpr int kDepthBits = 4;
constexpr int kThreads = 2;
constexpr int kBanks = 16;
constexpr int kSets = 128;
constexpr int kWays = 8;
constexpr int kMshrs = 16;
constexpr int kVictimEntries = 32;
constexpr int kWbEntries = 16;
constexpr int kSnoopQueueDepth = 4;
constexpr int kMaxDepth = 15;
constexpr int kConstrainedLines = 32;
constexpr int kEscalateAborts = 4;
constexpr int kRetryWindow = 2048;
constexpr int kFabIdWbBase = 16;
constexpr int kFabIdToken = 32;

constexpr uint64_t kPaddrMask = (uint64_t(1) << kPaddrBits) - 1;

inline uint64_t line_of(uint64_t addr) { return (addr & kPaddrMask) >> kOffsetBits; }
inline uint64_t word_addr(uint64_t addr) { return addr & kPaddrMask & ~uint64_t(7); }
inline int set_of_line(uint64_t line) { return int(line % kSets); }

// =============================================================================
// Port encodings (stv_pkg enums)
// =============================================================================
enum Size { SIZE_1 = 0, SIZE_2 = 1, SIZE_4 = 2, SIZE_8 = 3 };
enum LoadStatus { LD_OK = 0, LD_REPLAY = 1, LD_POISON = 2, LD_ABORTED = 3, LD_ERROR = 4 };
enum StoreOp {
  OP_ST = 0,
  OP_TXBEGIN = 1,
  OP_TXEND = 2,
  OP_TXABORT = 3,
  OP_TXSUSPEND = 4,
  OP_TXRESUME = 5,
  OP_TXSTAT = 6
};
enum TxStatus { TX_OK = 0, TX_ABORTED = 1 };
enum Cause {
  CAUSE_NONE = 0,
  CAUSE_TXS_PARITY = 1,
  CAUSE_ECC = 2,
  CAUSE_FABRIC = 3,
  CAUSE_CONFLICT_EXT = 4,
  CAUSE_CONFLICT_SIB = 5,
  CAUSE_CONFLICT_SELF = 6,
  CAUSE_CAPACITY = 7,
  CAUSE_NEST_OVERFLOW = 8,
  CAUSE_EXPLICIT = 9
};
enum Retry { RETRY_NONE = 0, RETRY_NOW = 1, RETRY_TOKEN = 2 };
enum ReqOp {
  REQ_RD_SHARED = 0,
  REQ_RD_UNIQUE = 1,
  REQ_UPGRADE = 2,
  REQ_WB_FULL = 3,
  REQ_WB_KEEP_EXCL = 4,
  REQ_WB_KEEP_SHARED = 5,
  REQ_TOKEN_ACQ = 6,
  REQ_TOKEN_REL = 7,
  REQ_COMP_ACK = 8
};
enum RspOp { RSP_GRANT_E = 0, RSP_COMP = 1, RSP_RETRY = 2 };
enum SnpOp { SNP_SHARED = 0, SNP_INV = 1 };
enum SrspOp { SRSP_ACK = 0, SRSP_ACK_DATA = 1, SRSP_RETRY = 2 };

const char* status_name(int s);
const char* op_name(int op);
const char* cause_name(int c);
const char* req_name(int op);

inline int size_bytes(int size) { return 1 << size; }
inline uint8_t size_mask(uint64_t addr, int size) {
  return uint8_t(((1u << size_bytes(size)) - 1) << (addr & 7));
}

// =============================================================================
// Channel payloads
// =============================================================================
struct LoadReq {
  int thread = 0;
  int id = 0;
  uint64_t addr = 0;
  int size = SIZE_8;
};

struct LoadRsp {
  int port = 0;
  int thread = 0;
  int id = 0;
  uint64_t data = 0;
  int status = 0;
};

struct StoreReq {
  int thread = 0;
  int op = OP_ST;
  uint64_t addr = 0;
  uint64_t data = 0;
  uint8_t mask = 0;
  bool constrained = false;
  uint8_t code = 0;
};

struct TxRsp {
  int thread = 0;
  int op = 0;
  int status = 0;
  int depth = 0;
  int cause = 0;
  int code = 0;
  bool conflict_valid = false;
  uint64_t conflict_addr = 0;
  int retry = 0;
};

struct AbortNote {
  int thread = 0;
  int cause = 0;
};

struct FabReq {
  int op = 0;
  int id = 0;
  int gen = 0;
  int resend = 0;
  uint64_t line = 0;
};

struct Beat {
  uint64_t word[4] = {0, 0, 0, 0};
  uint8_t poison = 0;
};

struct FabWdat {
  bool snoop = false;
  int id = 0;
  int beat = 0;
  Beat data;
};

struct FabSnp {
  int op = 0;
  int id = 0;
  uint64_t line = 0;
};

struct FabSrsp {
  int op = 0;
  int id = 0;
};

struct FabRsp {
  int op = 0;
  int id = 0;
  int gen = 0;
};

struct FabRdat {
  int id = 0;
  int gen = 0;
  bool exclusive = false;
  int beat = 0;
  Beat data;
};

struct LineData {
  uint64_t word[kLineWords] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint8_t poison = 0;
};

// =============================================================================
// Random numbers (splitmix64, so a seed gives the same run everywhere)
// =============================================================================
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  int range(int lo, int hi) { return lo + int(below(uint64_t(hi - lo + 1))); }
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

inline uint64_t mix64(uint64_t z) {
  z += 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

// =============================================================================
// Failure log
// =============================================================================
class Log {
 public:
  static Log& get();
  void fail(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  void info(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
  bool failed() const { return !failures_.empty(); }
  // Tests stop at the first failure unless told to keep going
  bool stopped() const { return failed() && !keep_going; }
  bool keep_going = false;
  void clear() {
    failures_.clear();
    dropped_ = 0;
  }
  const std::string& first() const { return failures_.front(); }
  size_t count() const { return failures_.size() + dropped_; }
  bool verbose = false;

 private:
  std::vector<std::string> failures_;
  size_t dropped_ = 0;
};

#define STV_FAIL(cyc, ...) ::stv::Log::get().fail((cyc), __VA_ARGS__)
#define STV_INFO(cyc, ...) ::stv::Log::get().info((cyc), __VA_ARGS__)

}  // namespace stv
