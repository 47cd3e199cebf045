// =============================================================================
// common.cpp : names and failure log
// =============================================================================
#include "common.h"

namespace stv {

const char* status_name(int s) {
  static const char* names[] = {"OK", "REPLAY", "POISON", "ABORTED", "ERROR"};
  return (s >= 0 && s < 5) ? names[s] : "?";
}

const char* op_name(int op) {
  static const char* names[] = {"ST", "TXBEGIN", "TXEND", "TXABORT", "TXSUSPEND", "TXRESUME", "TXSTAT"};
  return (op >= 0 && op < 7) ? names[op] : "?";
}

const char* cause_name(int c) {
  static const char* names[] = {"NONE",          "TXS_PARITY",    "ECC",      "FABRIC",
                                "CONFLICT_EXT",  "CONFLICT_SIB",  "CONFLICT_SELF",
                                "CAPACITY",      "NEST_OVERFLOW", "EXPLICIT"};
  return (c >= 0 && c < 10) ? names[c] : "?";
}

const char* req_name(int op) {
  static const char* names[] = {"RD_SHARED",      "RD_UNIQUE", "UPGRADE",   "WB_FULL", "WB_KEEP_EXCL",
                                "WB_KEEP_SHARED", "TOKEN_ACQ", "TOKEN_REL", "COMP_ACK"};
  return (op >= 0 && op < 9) ? names[op] : "?";
}

Log& Log::get() {
  static Log log;
  return log;
}

void Log::fail(uint64_t cycle, const char* fmt, ...) {
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  std::string line = "cycle " + std::to_string(cycle) + ": " + buf;
  if (failures_.size() < 50) {
    failures_.push_back(line);
    fprintf(stderr, "error: %s\n", line.c_str());
  } else {
    ++dropped_;
  }
}

void Log::info(uint64_t cycle, const char* fmt, ...) {
  if (!verbose) return;
  char buf[1024];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  fprintf(stderr, "%8llu  %s\n", (unsigned long long)cycle, buf);
}

}  // namespace stv
