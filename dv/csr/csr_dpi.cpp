// register table access for the csr testbench
#include "nsy_regs.h"

extern "C" int reg_count() { return NSY_REG_COUNT; }
extern "C" int reg_offset(int i) { return static_cast<int>(nsy_reg_table[i].offset); }
extern "C" int reg_reset(int i) { return static_cast<int>(nsy_reg_table[i].reset); }
extern "C" int reg_mask(int i) { return static_cast<int>(nsy_reg_table[i].mask); }
extern "C" int reg_access(int i) { return nsy_reg_table[i].access; }
extern "C" int reg_class(int i) { return nsy_reg_table[i].reg_class; }
extern "C" const char* reg_name(int i) { return nsy_reg_table[i].name; }
extern "C" int reserved_count() { return NSY_RESERVED_COUNT; }
extern "C" int reserved_base(int i) { return static_cast<int>(nsy_reserved_table[i].base); }
extern "C" int reserved_size(int i) { return static_cast<int>(nsy_reserved_table[i].size); }
extern "C" int access_ro() { return NSY_ACCESS_RO; }
extern "C" int access_rw() { return NSY_ACCESS_RW; }
extern "C" int access_wo() { return NSY_ACCESS_WO; }
extern "C" int access_w1c() { return NSY_ACCESS_W1C; }
extern "C" int class_mode() { return NSY_CLASS_MODE; }
extern "C" int class_tunable() { return NSY_CLASS_TUNABLE; }
extern "C" int class_control() { return NSY_CLASS_CONTROL; }
extern "C" int block_id() { return static_cast<int>(NSY_BLOCK_ID); }
extern "C" int offset_command() { return NSY_COMMAND_OFFSET; }
extern "C" int offset_irq_status() { return NSY_IRQ_STATUS_OFFSET; }
extern "C" int offset_irq_enable() { return NSY_IRQ_ENABLE_OFFSET; }
extern "C" int offset_stamp_lo() { return NSY_STAMP_TIME_LO_OFFSET; }
extern "C" int offset_stamp_hi() { return NSY_STAMP_TIME_HI_OFFSET; }
extern "C" int offset_id() { return NSY_ID_OFFSET; }
