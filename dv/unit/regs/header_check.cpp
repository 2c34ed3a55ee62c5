// Compile check of the register header, C++ and C-compatible uses
#include "tmk_regs.h"

static_assert(TMK_WEIGHT_TABLE(3) == 0x07Cu, "weight table offsets");
static_assert(TMK_CENSUS_POINT(23) == 0x15Cu, "census point offsets");
static_assert(TMK_REC_INVALID(1) == 0x260u, "record offsets");
static_assert(TMK_CENSUS_POINT_VALUE(-2, -3) == TMK_CENSUS_POINT0_RESET, "census point packing");
static_assert(TMK_CENSUS_POINT_VALUE(2, 3) == TMK_CENSUS_POINT5_RESET, "census point packing");
static_assert(((TMK_WEIGHT_TABLE0_RESET >> TMK_WEIGHT_ENTRY_SHIFT(0)) & TMK_WEIGHT_CODE_MASK) == 7u,
              "weight entry 0");
static_assert(TMK_ID_VALUE >> TMK_ID_BLOCK_SHIFT == 0x544D4Bu, "ID block");
static_assert((TMK_ID_VALUE & TMK_ID_MAJOR_MASK) >> TMK_ID_MAJOR_SHIFT == 1u, "ID major version");
static_assert((TMK_ID_VALUE & TMK_ID_MINOR_MASK) == 2u, "ID minor version");
static_assert(TMK_WEIGHT_ENTRY_REG(29) == 3u && TMK_WEIGHT_ENTRY_SHIFT(29) == 20u, "weight entry 29");
static_assert((TMK_UNIQUENESS_RATIO_MASK | TMK_UNIQUENESS_FLOOR_MASK) == TMK_UNIQUENESS_MASK,
              "uniqueness fields");

static_assert((TMK_SGM_CTRL_MODE | TMK_SGM_CTRL_P1_MASK | TMK_SGM_CTRL_P2_MASK) == TMK_SGM_CTRL_MASK,
              "SGM_CTRL fields");
static_assert(((TMK_SGM_CTRL_RESET & TMK_SGM_CTRL_P1_MASK) >> TMK_SGM_CTRL_P1_SHIFT) == 0u &&
                  ((TMK_SGM_CTRL_RESET & TMK_SGM_CTRL_P2_MASK) >> TMK_SGM_CTRL_P2_SHIFT) == 2u &&
                  (TMK_SGM_CTRL_RESET & TMK_SGM_CTRL_MODE) == 0u,
              "SGM_CTRL reset penalties and mode");

static_assert(TMK_SEARCH_OFFSET == TMK_SGM_CTRL + 4u, "SEARCH_OFFSET offset");
static_assert((TMK_SEARCH_OFFSET_MASK >> TMK_SEARCH_OFFSET_SHIFT) + 1u == TMK_SEARCH_RANGE,
              "SEARCH_OFFSET field");
static_assert(TMK_SEARCH_OFFSET_RESET == 0u && TMK_NDISP_RESET <= TMK_SEARCH_RANGE,
              "SEARCH_OFFSET reset is a legal window");
static_assert(TMK_CFG_ERR_SEARCH_OFFSET == (TMK_CFG_ERR_CENSUS_POINT << 1), "REC_CFG_ERR bit 12");

int main() { return 0; }
