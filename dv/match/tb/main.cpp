#define TB_CLASS Vtb_skr_match
#define TB_NAME "tb_skr_match"
#include "Vtb_skr_match.h"
#include "../../verilator/main.cpp"
