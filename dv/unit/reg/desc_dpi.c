/* Descriptor words for the register testbench, built with the firmware header */
#include "tv_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

static void copy_words(tv_desc_t d, int *w0, int *w1, int *w2, int *w3)
{
  *w0 = (int)d.word[0];
  *w1 = (int)d.word[1];
  *w2 = (int)d.word[2];
  *w3 = (int)d.word[3];
}

void tb_desc_load(int slot, int src, int bytes, int irq, int *w0, int *w1, int *w2, int *w3)
{
  copy_words(tv_desc_load((unsigned)slot, (uint32_t)src, (uint32_t)bytes, irq), w0, w1, w2, w3);
}

void tb_desc_bind(int model, int slot, int chan, int replace, int at_hop, int irq, int *w0,
                  int *w1, int *w2, int *w3)
{
  copy_words(tv_desc_bind((unsigned)model, (unsigned)slot, (unsigned)chan, replace,
                          (uint32_t)at_hop, irq),
             w0, w1, w2, w3);
}

void tb_desc_thresh(int model, int class_index, int on, int off, int refractory, int irq,
                    int *w0, int *w1, int *w2, int *w3)
{
  copy_words(tv_desc_thresh((unsigned)model, (unsigned)class_index, (unsigned)on,
                            (unsigned)off, (unsigned)refractory, irq),
             w0, w1, w2, w3);
}

#ifdef __cplusplus
}
#endif
