// Register addresses for the testbench

#pragma once

#include <cstdint>

namespace tb::reg {

constexpr uint16_t ID = 0x0000;
constexpr uint16_t VERSION = 0x0004;
constexpr uint16_t BUILD = 0x0008;
constexpr uint16_t STATUS = 0x000C;
constexpr int INIT_CYCLES = 2048;
constexpr uint16_t CTRL = 0x0010;
constexpr uint16_t CREDIT_CAP = 0x0014;
constexpr uint16_t IDLE_LIMIT = 0x0018;
constexpr uint16_t IDLE_RET_TIME = 0x001C;
constexpr uint16_t CREDIT_HOLD_TIME = 0x0020;
constexpr uint16_t THRESH_SHIFT = 0x0024;
constexpr uint16_t RESYNC_INTERVAL = 0x0028;
constexpr uint16_t ALLOC_WEIGHT = 0x002C;
constexpr uint16_t CREDIT_WEIGHT = 0x0030;
constexpr uint16_t CREDIT_SHARE = 0x0038;
constexpr uint16_t PORT_EN_IN_LO = 0x0040;
constexpr uint16_t PORT_EN_IN_HI = 0x0044;
constexpr uint16_t PORT_EN_OUT_LO = 0x0048;
constexpr uint16_t PORT_EN_OUT_HI = 0x004C;
constexpr uint16_t INT_STATUS = 0x0080;
constexpr uint16_t INT_ENABLE = 0x0084;
constexpr uint16_t INT_TEST = 0x0088;
constexpr uint16_t ERR_FIRST = 0x0090;
constexpr uint16_t ERR_COUNT = 0x0094;
constexpr uint16_t ERR_CLEAR = 0x0098;
constexpr uint16_t STAT_BASE = 0x1000;

constexpr uint32_t ID_VALUE = 0x4D534643;
constexpr uint32_t VERSION_VALUE = 0x00010000;

// Interrupt status bits
constexpr uint32_t INT_ECC_UNCORR = 1u << 0;
constexpr uint32_t INT_HDR_DROP = 1u << 1;
constexpr uint32_t INT_Q_MISMATCH = 1u << 2;
constexpr uint32_t INT_PLANE_ERR = 1u << 3;
constexpr uint32_t INT_SEQ_GAP = 1u << 4;
constexpr uint32_t INT_SEQ_REPEAT = 1u << 5;
constexpr uint32_t INT_FATAL = 1u << 6;
constexpr uint32_t INT_RX_DROP = 1u << 7;
constexpr uint32_t INT_CONG_DROP = 1u << 8;

constexpr uint16_t stat(int index, int event) {
  return static_cast<uint16_t>(STAT_BASE + (index * 32 + event) * 4);
}

}  // namespace tb::reg
