/* Tarvisio-KWS engine and detection reference model */
#ifndef TVM_ENG_H
#define TVM_ENG_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TVM_ENG_BANDS 40
#define TVM_ENG_FRAMES 64
#define TVM_ENG_WORDS 768
#define TVM_ENG_WORD_BYTES 64
#define TVM_ENG_LANES 64
#define TVM_ENG_MAX_LAYERS 32
#define TVM_ENG_MAX_CLASSES 16
#define TVM_ENG_MAX_CH 256
#define TVM_ENG_IMAGE_MAX 32768
#define TVM_ENG_IMAGE_MIN 72
#define TVM_ENG_MODELS 2
#define TVM_ENG_EVENT_DEPTH 16

#define TVM_ENG_MAGIC 0x4B575654u

enum {
  TVM_ENG_KIND_CONV = 0,
  TVM_ENG_KIND_DWCONV = 1,
  TVM_ENG_KIND_PWCONV = 2,
  TVM_ENG_KIND_AVGPOOL = 3,
  TVM_ENG_KIND_GAPOOL = 4,
  TVM_ENG_KIND_FC = 5,
  TVM_ENG_KIND_TPOOL = 6,
  TVM_ENG_KIND_GRU = 7
};

#define TVM_ENG_RING_DEPTH_MAX 64
#define TVM_ENG_TPOOL_MAX 64
#define TVM_ENG_HOPS_MAX 65535

enum {
  TVM_ENG_CLAMP_NONE = 0,
  TVM_ENG_CLAMP_RELU = 1,
  TVM_ENG_CLAMP_RELU6 = 2,
  TVM_ENG_CLAMP_GATE = 3
};

/* GRU layers: units, gate values with 8 fraction bits, passes in engine order */
#define TVM_ENG_GRU_UNITS_MAX 64
#define TVM_ENG_GATE_MIN (-2048)
#define TVM_ENG_GATE_MAX 2047
enum {
  TVM_ENG_GRU_R = 0,
  TVM_ENG_GRU_Z = 1,
  TVM_ENG_GRU_NH = 2,
  TVM_ENG_GRU_NX = 3,
  TVM_ENG_GRU_PASSES = 4
};

/* Dead-input masks: up to 256 channels, or I + H elements of a GRU */
#define TVM_ENG_MASK_WORDS 5

/* Error codes as in ERR_STATUS */
enum {
  TVM_ENG_OK = 0,
  TVM_ENG_ERR_LOAD_CRC = 4,
  TVM_ENG_ERR_MODEL_BAD = 8,
  TVM_ENG_ERR_STREAM_BAD = 10
};

typedef struct {
  int kind, kh, kw, sy2, sx2, pad_y, pad_x, clamp, relu6_max, w8;
  int in_ch, out_ch;
  uint32_t w_offset, w_bytes, p_offset;

  /* derived */
  int in_ly, in_lx, out_ly, out_lx;
  int in_vector, out_vector;
  int in_buf, last;
  int in_plane_words, out_plane_words;
  int out_words;
  int tiles;
  int filter_size;
  int8_t *weights;        /* dense, [oc][filter position], FC [oc][ic], GRU [block][unit] */
  int records;            /* parameter records, 4 H for a GRU */
  int32_t bias[TVM_ENG_MAX_CH];
  uint32_t mult[TVM_ENG_MAX_CH];
  int shift[TVM_ENG_MAX_CH];
  uint32_t stream_bytes;  /* bytes the decoder consumes for one pass */
  int stream_error;       /* every pass stops at a stream error */
  uint32_t decode_cycles; /* cycles of one decoded pass by the two-step rule */

  /* streaming models */
  int ring_base, ring_buf, ring_depth, ring_words, tpool_n, out_base, out_buf;
  int ring_bitmap;        /* 0 in a full-recompute model, whatever the descriptor holds */
  int in_step_words, out_step_words;
  int passes;             /* term passes of one run of the layer */
} tvm_eng_layer;

typedef struct {
  uint8_t image[TVM_ENG_IMAGE_MAX];
  uint32_t bytes;
  int n_layers, n_classes, ly0, lx0;
  int stream, warmup, foot[2];
  int sub_rows, pitch, pitch_log2, sub_words;
  tvm_eng_layer layer[TVM_ENG_MAX_LAYERS];
  int header_ok;
  int checked;            /* layers that passed their checks */
  int stream_layer;       /* first layer with a stream error, -1 for none */
  char error[200];
} tvm_eng_model;

/* One term of the wdec stream, or an end-of-pass token */
typedef struct {
  uint8_t eop, neg, shift, first, last, dense, h;
  uint16_t oc, ic, tap, empty;
  uint64_t lane_nz, lane_neg;
  uint8_t lane_shift[TVM_ENG_LANES];
} tvm_eng_term;

/* GRU events of one run, for the cover points */
typedef struct {
  uint64_t steps, h_all_dead, gate_low, gate_high, index_zero, index_top, out_low, out_high;
} tvm_eng_gru_cover;

typedef struct {
  int ran;                        /* streaming: the layer ran in this hop */
  int buf;
  int words;
  uint16_t word[TVM_ENG_WORDS];   /* buffer word of each write, in write order */
  uint8_t data[TVM_ENG_WORDS][TVM_ENG_WORD_BYTES];
  uint64_t terms;                 /* terms the column retires in this layer */
  uint64_t live_terms;            /* terms of the inputs the figure counts live */
  uint64_t all_terms;             /* terms with skipping off */
  uint64_t dropped;               /* weights dropped over every pass */
  uint64_t decoded;               /* nonzero weights decoded and dense words fetched */
  uint64_t decode_cycles;         /* two-step rule over the decoded sparse passes */
  int pass_terms;                 /* entries of one wdec pass incl. EOP (0 for pooling) */
  int passes;
  tvm_eng_term *pass;             /* one pass with every input live */
  uint64_t (*dead)[TVM_ENG_MASK_WORDS]; /* dead input mask of each pass, bit c of word c / 64 */
  uint64_t (*figure_dead)[TVM_ENG_MASK_WORDS]; /* inputs the live-term figure counts dead */
  tvm_eng_gru_cover gru;
} tvm_eng_layer_out;

/* A run that stops at a stream error has n_layers up to the failing layer and no logits */
typedef struct {
  int zero_skip;                  /* set by the caller, kept across runs */
  int n_layers;
  int stream_layer;
  tvm_eng_layer_out layer[TVM_ENG_MAX_LAYERS];
  int n_classes;
  int8_t logits[TVM_ENG_MAX_CLASSES];
  uint64_t terms, live_terms, all_terms, dropped, decoded, decode_cycles;

  /* streaming hop: the copy of one step (and its bitmap word when layer 0's ring has them),
     whether logits came out and whether they are decided */
  int stream;
  uint32_t stream_hop;
  int copy_buf, copy_word, copy_words;
  uint8_t copy_data[TVM_ENG_WORD_BYTES];
  uint8_t copy_bitmap[TVM_ENG_WORD_BYTES];
  int has_logits, decide;
} tvm_eng_result;

/* Counters of one layer's input ring */
typedef struct {
  int write, steps, phase;
} tvm_eng_ring;

/* Stream state of one model position: counters as the block keeps them, ring contents as
   step histories, and the record of the stream for the full-mode check */
typedef struct {
  uint32_t hops;
  tvm_eng_ring ring[TVM_ENG_MAX_LAYERS];
  uint8_t *slots[TVM_ENG_MAX_LAYERS];

  int record_max, frames;
  int8_t *frame;                            /* [frames][40] */
  int8_t *logits;                           /* [frames][16] */
  uint8_t *has_logits;                      /* [frames] */
  int produced[TVM_ENG_MAX_LAYERS];         /* output steps of each layer */
  int capacity[TVM_ENG_MAX_LAYERS];
  uint8_t *history[TVM_ENG_MAX_LAYERS];     /* [produced][out_step_words * 64] */
  int overflow;
} tvm_eng_stream;

/* Detection state */
typedef struct {
  uint8_t on_thr[TVM_ENG_MAX_CLASSES], off_thr[TVM_ENG_MAX_CLASSES];
  uint8_t refr_len[TVM_ENG_MAX_CLASSES];
  uint8_t on[TVM_ENG_MAX_CLASSES], refr[TVM_ENG_MAX_CLASSES];
  uint8_t history[16][TVM_ENG_MAX_CLASSES];
  int count, head;
} tvm_eng_det_model;

typedef struct {
  uint32_t hop;
  int model, cls, score;
} tvm_eng_event;

typedef struct {
  tvm_eng_det_model model[TVM_ENG_MODELS];
  uint32_t det_cfg;
  tvm_eng_event fifo[TVM_ENG_EVENT_DEPTH];
  int fifo_head, fifo_count;
  int overflows;
} tvm_eng_det;

/* Image */
uint32_t tvm_eng_crc32(const uint8_t *data, size_t bytes);
int tvm_eng_check_crc(const uint8_t *image, size_t bytes);
int tvm_eng_parse(tvm_eng_model *model, const uint8_t *image, size_t bytes);
void tvm_eng_free(tvm_eng_model *model);
int tvm_eng_stream_layer(const tvm_eng_model *model);

/* Arithmetic */
int tvm_eng_csd(int weight, int neg[2], int shift[2]);
int tvm_eng_requant(int64_t acc, int32_t bias, uint32_t mult, int shift, int clamp, int relu6_max);

/* INT8 canonical-signed-digit form: digit[k] of bit k in {-1, 0, +1}, returns the nonzero count */
int tvm_eng_csd8(int weight, int digit[8]);

/* Gate stage of a GRU unit: table index of a gate value, the two tables over a signed index,
   and h' from the requantized gate values g_r, g_z, b (NH), a (NX) and the state h */
int tvm_eng_gate_index(int value);
int tvm_eng_gate_sigmoid(int index);
int tvm_eng_gate_tanh(int index);
int tvm_eng_gate_step(int g_r, int g_z, int b, int a, int h);

/* One GRU step of I inputs and H units. weights holds the dense blocks in image order (R and Z
   over x then h, NH over h, NX over x), block k at weights + k H, and bias, mult and shift the
   4 H records, record k H + u for pass k and unit u. gates, when not NULL, receives the 4 H
   requantized gate values in the same order (g_r, g_z, b, a). Returns 0, or -1 for sizes out
   of range. */
int tvm_eng_gru_step(int in_ch, int units, const int8_t *x, const int8_t *h, const int8_t *weights,
                     const int32_t *bias, const uint32_t *mult, const int *shift, int8_t *h_next,
                     int32_t *gates);

/* The same step for GRU layer l of a parsed model; -1 when l is not a GRU */
int tvm_eng_gru_layer_step(const tvm_eng_model *model, int l, const int8_t *x, const int8_t *h,
                           int8_t *h_next);

/* Layout */
int tvm_eng_plane_words(const tvm_eng_model *model, int ly, int lx);
void tvm_eng_plane_to_words(const tvm_eng_model *model, int ly, int lx, const int8_t *plane,
                            uint8_t *words);
void tvm_eng_words_to_plane(const tvm_eng_model *model, int ly, int lx, const uint8_t *words,
                            int8_t *plane);
void tvm_eng_feature_words(const tvm_eng_model *model, const int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES],
                           uint8_t *words);

/* Term stream of one pass, NULL mask for every input live; returns entries incl. EOP. A GRU
   has the tv_wdec passes R, Z, NH and NX (0 to 3) and a mask over x_i (bit i) and h_u (bit
   I + u); every other layer's wdec passes are all alike, so pass is not looked at. */
int tvm_eng_pass_terms(const tvm_eng_layer *layer, const uint64_t *dead, tvm_eng_term *list);
int tvm_eng_pass_terms_at(const tvm_eng_layer *layer, int pass, const uint64_t *dead,
                          tvm_eng_term *list);

/* Decode cycles of one pass over a weight stream by the two-step rule */
uint32_t tvm_eng_decode_cycles(const uint8_t *stream, uint32_t bytes, int out_ch, int filter_size);

/* Bitmap word of a plane step: bit c set when every segment line of channel c is zero */
void tvm_eng_step_bitmap(const uint8_t *step, int rows, int level, int channels, uint8_t *word);

/* Inference */
tvm_eng_result *tvm_eng_result_new(void);
void tvm_eng_result_free(tvm_eng_result *result);
int tvm_eng_run(const tvm_eng_model *model, const int8_t map[TVM_ENG_BANDS][TVM_ENG_FRAMES],
                tvm_eng_result *result);

/* Streaming */
int tvm_eng_stream_init(tvm_eng_stream *stream, const tvm_eng_model *model, int record_max);
void tvm_eng_stream_restart(tvm_eng_stream *stream);
void tvm_eng_stream_free(tvm_eng_stream *stream);
int tvm_eng_stream_hop(const tvm_eng_model *model, tvm_eng_stream *stream,
                       const int8_t frame[TVM_ENG_BANDS], const int base[2], tvm_eng_result *result);
int tvm_eng_stream_check(const tvm_eng_model *model, const tvm_eng_stream *stream, char *message,
                         size_t size);
int tvm_eng_fits(const tvm_eng_model *first, const tvm_eng_model *second);

/* Detection */
uint32_t tvm_eng_exp(int d);
void tvm_eng_softmax(const int8_t *logits, int n_classes, uint8_t *posterior);
void tvm_eng_det_reset(tvm_eng_det *det);
void tvm_eng_det_clear(tvm_eng_det *det, int model);
void tvm_eng_det_thresh(tvm_eng_det *det, int model, int cls, int on, int off, int refractory);
int tvm_eng_det_smooth(tvm_eng_det *det, int model, int n_classes, const uint8_t *posterior,
                       uint8_t *smoothed);
int tvm_eng_det_hysteresis(tvm_eng_det *det, int model, int n_classes, uint32_t hop,
                           const uint8_t *smoothed);
int tvm_eng_det_decide(tvm_eng_det *det, int model, int n_classes, uint32_t hop,
                       const int8_t *logits);
int tvm_eng_det_pop(tvm_eng_det *det, tvm_eng_event *event);

#ifdef __cplusplus
}
#endif

#endif
