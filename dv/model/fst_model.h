/* Forestay-FRC transaction-level reference model */
#ifndef FST_MODEL_H
#define FST_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * One model instance per process. Every call below takes only int, unsigned int,
 * pointers to them and fixed-size arrays, so the SystemVerilog imports in
 * fst_model_dpi.svh bind to these functions directly.
 *
 * Pixels, in and out, are 30-bit words: R in bits 29:20, G in 19:10, B in 9:0.
 * Addresses are AXI byte addresses. Frames are counted from 0 in posting order
 * after reset (the index), sequence numbers are the 16-bit values the block gives.
 */

/* Result codes */
#define FST_OK 0
#define FST_MISMATCH 1
#define FST_UNKNOWN 2
#define FST_INCONSISTENT 3

/* AXI responses */
#define FST_RESP_OKAY 0
#define FST_RESP_SLVERR 2

/* Observed queue level not known */
#define FST_LEVEL_UNKNOWN (-1)

/* Setup and reset */

/* Build options of the design under test, then a reset. Also clears the memory errors
 * and strict timing. */
void fst_model_init(int cadence_en, int bidir_en, int cmf_en, int max_width, int max_height);

/* Hardware reset: registers, queue, timeline, frames and error records. The memory image
 * and persistent read errors are kept, like the memory model. */
void fst_model_reset(void);

/* Text of the last FST_MISMATCH or FST_INCONSISTENT result, empty if none. */
const char *fst_model_last_error(void);

/* Memory image */

/* Mirror of every write the testbench makes into the memory model. The model snapshots a
 * frame's pixels from this image when the post is accepted, so a buffer may be rewritten
 * once its descriptor has retired. */
void fst_model_mem_write_word(unsigned int addr, unsigned int data);
void fst_model_mem_write_line(unsigned int addr, const unsigned int *line16);
unsigned int fst_model_mem_read_word(unsigned int addr);

/* Registers */

/* One AXI4-Lite write as the block completes it. Returns the expected BRESP.
 * observed_resp is the BRESP the design gave. It is used only for a post when the queue
 * level is unknown (see fst_model_queue_level): then an otherwise valid post follows the
 * observed response, SLVERR being taken as QUEUE_FULL. Pass -1 if not known, and such a
 * post is then taken as accepted. */
int fst_model_reg_write(unsigned int addr, unsigned int data, unsigned int strb,
                        int observed_resp);

/* One AXI4-Lite read. Returns the expected RRESP, and in *data the expected value and in
 * *mask the bits that the model predicts exactly. Timing-dependent registers and bits
 * (STATUS, counters, RETIRE_COUNT, OUT_COUNT and OUT_*, interrupt and error bits set by
 * the scheduler, ingest or bus errors before fst_model_settle) have mask bits clear. The
 * output frame record is checked through fst_model_out_start instead. RD_BYTES_INGEST,
 * RD_BYTES_PREV, RD_BYTES_SWIN, RD_BYTES_FIELD and WR_BYTES are predicted after
 * fst_model_settle, as long as no CNT_CLEAR was written while frames were being ingested or
 * pairs estimated. A pair's window, statistics and temporal reads and its field writes count
 * once its pair record went through fst_model_check_write, and while a pair has field writes
 * but no record the five are open. RD_BYTES_PLAN is never predicted, because the
 * specification leaves the number of the planner's reads open. */
int fst_model_reg_read(unsigned int addr, unsigned int *data, unsigned int *mask);

/* Queue level seen by the next post, as observed by the testbench (0 to 4), or
 * FST_LEVEL_UNKNOWN. After reset the level is 0 and known. While CTRL.ENABLE is 0 the
 * scheduler takes nothing, so a known level stays exact and every accepted post raises it
 * by one. While CTRL.ENABLE is 1 a level given here holds for the next post only, and the
 * level is unknown otherwise. Writing CTRL.ENABLE from 1 to 0 leaves it unknown until this
 * call gives it. */
void fst_model_queue_level(int level);

/* Declares that the block is quiet: every accepted frame has been taken and ingested, every
 * estimation that started has written its pair record, and every pending event has happened. Interrupt and error bits that the model knows will be
 * set then become predicted. For ERR_FIRST, bus errors count in the order they were
 * reported. A PTS error happens when the scheduler takes its frame, so a bus error reported
 * after its post leaves ERR_FIRST open, as does a W1C that may have raced a pending event. */
void fst_model_settle(void);

/* Expected o_irq from predicted bits: 0, 1, or FST_UNKNOWN. */
int fst_model_irq(void);

/* Frames */

/* Number of accepted posts since reset. */
int fst_model_frame_count(void);

/* Used timestamp p of frame index (33 bits, returned as upper bit in *hi). */
int fst_model_frame_pts(int index, unsigned int *lo, unsigned int *hi);

/* Sequence number of frame index, or -1. */
int fst_model_frame_seq(int index);

/* Read errors seen by the memory model. addr is the address of the failing 32-byte beat.
 * id 4: the beat of the ingested frame reads as zero and the frame is bad.
 * id 5: the beat of the previous luma plane reads as zero and the ingested frame is bad.
 * id 0 to 3: a persistent error zeroes the 16 pixels of that 64-byte read in every output
 * frame; a one-time error makes the pixels that use it undefined in output frame
 * out_number (-1 for the newest started).
 * id 6, and id 7 on B's statistics or A's fields: the oldest pair not yet estimated that
 * reads that slot is bad. Other id 7 errors are taken as the planner's.
 * persistent: the memory model fails this address on every read. */
void fst_model_read_error(int id, unsigned int addr, int persistent, int out_number);

/* Write error (BRESP not OKAY) on a workspace write at addr. A luma-plane, statistics or
 * frame-record write makes its frame bad, and a field or pair-record write its pair. */
void fst_model_write_error(unsigned int addr);

/* Checks one 64-byte write of the block against the model. The workspace slot and region
 * come from the address. Decimator writes are given to the oldest frame whose ingest is
 * not done, and its ingest is done once both lines of its frame record were written.
 * Field and pair-record writes belong to the pair that ends with the newest frame in that
 * slot. They are estimated from the model's own planes and statistics and from the previous
 * pair's records as written, which is why field writes are also copied into the memory
 * image. The pair record must follow every field line of its pair, and once it is seen the
 * pair has a field set as if fst_model_pair_field had been called. expect16 receives the
 * expected line (may be NULL). Returns FST_OK, FST_MISMATCH or FST_UNKNOWN (a field line of
 * a bad pair, whose contents are open). */
int fst_model_check_write(unsigned int addr, const unsigned int *line16, unsigned int *expect16);

/* Expected 64-byte line at offset inside the slot of frame index, for a luma-plane,
 * statistics, static-map or frame-record line. Returns FST_OK or FST_UNKNOWN. */
int fst_model_expected_line(int index, unsigned int offset, unsigned int *line16);

/* Slot that frame index was seen writing, or -1. */
int fst_model_frame_slot(int index);

/* Frame record flags and frame SAD of frame index, from its decimation as far as the model
 * knows it. Returns FST_OK or FST_UNKNOWN. */
int fst_model_frame_stat(int index, unsigned int *flags, unsigned int *frame_sad);

/* Output frames */

/* Strict timing: no frame may be late. The model decides ingested(i) as "frame i was
 * posted" and pair_ready(a) as ingested(a + 1) with equal sizes, and the observed flags
 * must match. Otherwise the model replays ADVANCE, NEXT_INGESTED and PAIR_READY. */
void fst_model_strict_timing(int on);

/* One output frame start. obs_flags is the observed OUT_FLAGS of this frame. The output
 * settings (OUT_PERIOD, MODE_CTRL, FALLBACK_CTRL, POWER_CTRL) are committed from the
 * model's register copy at this call, so the testbench calls it before any later write to
 * them. Returns the expected record: sequence numbers, phase, flags and size (width in
 * 11:0, height in 27:16). The flags include CUT and the fade level FADE in 24:16. The
 * fallback takes B's scene-cut flag from the model's own decimation and words 1 and 2 of
 * the pair record from the memory image, as the block wrote them. Returns FST_OK, or FST_INCONSISTENT when the observed flags
 * cannot be true (then the record follows the model's own choice where it can). Once any
 * decimator write has been checked since reset, a frame counts as ingested only after both
 * lines of its frame record went through fst_model_check_write. In strict timing a
 * difference in ADVANCE, NEXT_INGESTED or PAIR_READY returns FST_MISMATCH. */
int fst_model_out_start(unsigned int obs_flags, unsigned int *seq_a, unsigned int *seq_b,
                        unsigned int *phase, unsigned int *flags, unsigned int *size);

/* Output frames started since reset. */
unsigned int fst_model_out_count(void);

/* Index of the current frame A (-1 before the first output frame). */
int fst_model_out_a_index(void);

/* Largest RETIRE_COUNT allowed so far: frames before the current A. */
unsigned int fst_model_retire_max(void);

/* Expected pixel (x, y) of output frame number (0 for the first since reset). Returns the
 * 30-bit pixel, or -1 when undefined (one-time tile error) or not known (frame too old or
 * not started). The last 16 output frames are kept. */
int fst_model_out_pixel(unsigned int number, int x, int y);

/* Pixel library, per 30-bit pixel, for the interpolation units */

/* Luma Y = (77 R + 150 G + 29 B + 128) >> 8 of a 30-bit pixel. */
unsigned int fst_model_luma10(unsigned int pix);

/* Side value at (X, Y) in 1/16 pixel of a width x height frame held as 30-bit words
 * (C only, not imported). */
unsigned int fst_model_bilinear(const unsigned int *frame, int width, int height, int sx,
                                int sy);

/* Mode value (1 to 5, or 8 for side A only, 9 for side B only) from a, b and the
 * co-located a0, b0 at weight w (0 to 256). */
unsigned int fst_model_mode_pixel(int mode, unsigned int a, unsigned int b, unsigned int a0,
                                  unsigned int b0, int w);

/* Overlap blend of own, horizontal and vertical neighbour values, weights in eighths. */
unsigned int fst_model_overlap(unsigned int own, unsigned int horiz, int nh, unsigned int vert,
                               int nv);

/* Displacements in 1/16 pixel of vector component v (pixels) at phase alpha, unfaded. */
int fst_model_disp_a(int v, unsigned int alpha);
int fst_model_disp_b(int v, unsigned int alpha);

/* Faded weight of side 0 (A, alpha) or side 1 (B, 2^16 - alpha) at fade level fade. */
unsigned int fst_model_fade_weight(unsigned int alpha, int fade, int side);

/* Projection planner */

/* Block sides and tile-cap outcomes returned by the block queries */
#define FST_SIDE_BOTH 0
#define FST_SIDE_A 1
#define FST_SIDE_B 2
#define FST_SUBST_NONE 0
#define FST_SUBST_LEFT 1
#define FST_SUBST_ZERO 2

/* Pair record of the pair that ends with frame index ([0] bad, [1] field valid) and the byte
 * address of the workspace slot that holds its fields. An output frame that shows the pair
 * with field valid and neither frame nor pair bad plans it from the field records in the
 * memory image at its start (fst_model_out_start). A pair never given here has no field set.
 * The fallback reads words 1 and 2 of the pair record at slot_base + 0x268000 from the memory
 * image, so a caller that writes fields itself also writes the pair record there. */
void fst_model_pair_field(int index, unsigned int slot_base, unsigned int pair_flags);

/* Plans one pair at phase alpha from its field records as they lie in DRAM, pitch_words
 * 32-bit words apart (C only, not imported). backward may be NULL when bidir_en is 0.
 * policy and threshold are the MODE_CTRL fields. The plan is kept for the queries below
 * until the next plan call. Returns FST_OK, or FST_UNKNOWN for bad arguments. */
int fst_model_plan_fields(const unsigned int *forward, const unsigned int *backward,
                          int pitch_words, int width, int height, unsigned int alpha, int policy,
                          int threshold, int bidir_en, int cmf_en);

/* Fade level (0 to 256) and POWER_CTRL bit 1 (skip static blocks) for the plan calls that
 * follow. Until the first call they are 256 and 0. */
void fst_model_plan_options(int fade, int skip_static);

/* Same, with the records read from the memory image at slot_base + 0x228000 and 0x248000. */
int fst_model_plan_memory(unsigned int slot_base, int width, int height, unsigned int alpha,
                          int policy, int threshold, int bidir_en, int cmf_en);

/* Output block (bx, by) of the last plan: final vector in pixels (A to B), mode as
 * interpolated (1 to 5, after the +-2-row bound and CMF_EN), side and tile-cap outcome. */
int fst_model_plan_block(int bx, int by, int *vx, int *vy, int *mode, int *side,
                         int *substitute);

/* 1 when output block (bx, by) of the last plan is copied from A as a static block, 0 when it
 * is interpolated, -1 outside the plan. */
int fst_model_plan_block_copy(int bx, int by);

/* Tile rows charged on side 0 (A) or 1 (B) in output block row by of the last plan, or -1. */
int fst_model_plan_row_charge(int by, int side);

/* Output pixel (x, y) of the last plan from frames A and B held as 30-bit words (C only). */
unsigned int fst_model_plan_pixel(const unsigned int *frame_a, const unsigned int *frame_b, int x,
                                  int y);

/* Output block (bx, by) of output frame number, as fst_model_plan_block. A frame with zero
 * vectors gives zero vectors and the average. FST_UNKNOWN for a LONE or repeat frame. */
int fst_model_out_block(unsigned int number, int bx, int by, int *vx, int *vy, int *mode,
                        int *side, int *substitute);

/* 1 when output block (bx, by) of output frame number is an exact copy of one input frame
 * (a LONE, policy 7, cut or skipped repeat frame, or a static block under POWER_CTRL bit 1),
 * 0 when it is interpolated, -1 when not known. */
int fst_model_out_block_copy(unsigned int number, int bx, int by);

/* Motion estimation and post-processing */

/* Paths a block can take, as returned by fst_model_me_path */
#define FST_PATH_STATIC 0
#define FST_PATH_PREDICTORS 1
#define FST_PATH_STEP 2
#define FST_PATH_MAIN 3

/* Estimates and post-processes one pair from the memory image: luma planes of A and B at
 * a_plane and b_plane with the given pitch in bytes, B's block statistics at bstat (pitch
 * bstat_pitch), and, when prev_valid, the previous pair's final forward and backward records
 * at prev_fwd and prev_bwd (pitch field_pitch). width, height, range_x, range_y and
 * me_thresh are the descriptor settings of B (ranges above 96 and 48 act as 96 and 48).
 * pair_bad only sets bit 0 of pair word 0. Without bidir_en only the forward field is
 * computed and prev_bwd is not read. The result is kept for the queries below until the next
 * call. Returns FST_OK, or FST_UNKNOWN for bad arguments. */
int fst_model_me_pair(unsigned int a_plane, unsigned int b_plane, int pitch, unsigned int bstat,
                      int bstat_pitch, int prev_valid, unsigned int prev_fwd,
                      unsigned int prev_bwd, int field_pitch, int width, int height, int range_x,
                      int range_y, int me_thresh, int bidir_en, int pair_bad);

/* Raw estimator output of block (bx, by) of field 0 (forward) or 1 (backward): vector in
 * full-resolution pixels and its SAD. FST_OK, or FST_UNKNOWN outside the last pair. */
int fst_model_me_raw(int field, int bx, int by, int *vx, int *vy, int *sad);

/* Final 32-bit field record of block (bx, by), 0 outside the last pair. */
unsigned int fst_model_me_record(int field, int bx, int by);

/* Pair record word k (0 to 15) of the last pair. */
unsigned int fst_model_me_pair_word(int k);

/* Candidates evaluated by field in block row by (-1 outside the last pair), and the path of
 * block (bx, by) (FST_PATH_*, -1 outside). */
int fst_model_me_row_candidates(int field, int by);
int fst_model_me_path(int field, int bx, int by);

#ifdef __cplusplus
}
#endif

#endif
