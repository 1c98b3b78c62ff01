#ifndef SPW_MODEL_H
#define SPW_MODEL_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void spw_model_init(int seed);
void spw_model_map(int ways, long long spad_base);
void spw_model_tile_reset(long long op);
void spw_model_l2_loss(long long op);

void spw_model_spad_store(int offset, int data, int strb);
int spw_model_spad_check(int offset, int data);
int spw_model_spad_word(int offset);
int spw_model_spad_defined(int offset);

void spw_model_store(long long op, long long addr, int data, int strb);
void spw_model_load_begin(long long op);
int spw_model_load_check(long long op, long long addr, int data);
void spw_model_load_end(long long op);
void spw_model_acquire(long long op);
void spw_model_acquire_late(long long op);

int spw_model_write_check(long long handle, long long block, const svBitVecVal *mask,
                          const svBitVecVal *data);
void spw_model_write_perform(long long handle);
void spw_model_write_drop(long long handle);
void spw_model_ack(void);
void spw_model_vt_write(int tile, long long addr, int data, int strb);
void spw_model_l2_block(long long block, svBitVecVal *data);
int spw_model_l2_byte(long long addr);
int spw_model_release_check(long long op);
long long spw_model_writes_performed(void);
const char *spw_model_message(void);
int spw_model_amo(int op, int old_word, int operand_word, int cmp_word);
int spw_model_l2_atomic(long long addr, int op, int operand, int cmp);
void spw_model_spad_forget(int offset);

#ifdef __cplusplus
}
#endif

#endif
