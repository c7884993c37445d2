// Reference model imports, see dv/model/fst_model.h for each call
`ifndef FST_MODEL_DPI_SVH
`define FST_MODEL_DPI_SVH

// Result codes
localparam int FST_OK = 0;
localparam int FST_MISMATCH = 1;
localparam int FST_UNKNOWN = 2;
localparam int FST_INCONSISTENT = 3;
localparam int FST_LEVEL_UNKNOWN = -1;

// Setup and reset
import "DPI-C" function void fst_model_init(input int cadence_en, input int bidir_en,
                                            input int cmf_en, input int max_width,
                                            input int max_height);
import "DPI-C" function void fst_model_reset();
import "DPI-C" function string fst_model_last_error();

// Memory image
import "DPI-C" function void fst_model_mem_write_word(input int unsigned addr,
                                                      input int unsigned data);
import "DPI-C" function void fst_model_mem_write_line(input int unsigned addr,
                                                      input int unsigned line16[16]);
import "DPI-C" function int unsigned fst_model_mem_read_word(input int unsigned addr);

// Registers
import "DPI-C" function int fst_model_reg_write(input int unsigned addr, input int unsigned data,
                                                input int unsigned strb, input int observed_resp);
import "DPI-C" function int fst_model_reg_read(input int unsigned addr,
                                               output int unsigned data,
                                               output int unsigned mask);
import "DPI-C" function void fst_model_queue_level(input int level);
import "DPI-C" function void fst_model_settle();
import "DPI-C" function int fst_model_irq();

// Frames
import "DPI-C" function int fst_model_frame_count();
import "DPI-C" function int fst_model_frame_pts(input int index, output int unsigned lo,
                                                output int unsigned hi);
import "DPI-C" function int fst_model_frame_seq(input int index);
import "DPI-C" function void fst_model_read_error(input int id, input int unsigned addr,
                                                  input int persistent, input int out_number);
import "DPI-C" function void fst_model_write_error(input int unsigned addr);
import "DPI-C" function int fst_model_check_write(input int unsigned addr,
                                                  input int unsigned line16[16],
                                                  output int unsigned expect16[16]);
import "DPI-C" function int fst_model_expected_line(input int index, input int unsigned offset,
                                                    output int unsigned line16[16]);
import "DPI-C" function int fst_model_frame_slot(input int index);
import "DPI-C" function int fst_model_frame_stat(input int index, output int unsigned flags,
                                                 output int unsigned frame_sad);

// Output frames
import "DPI-C" function void fst_model_strict_timing(input int on);
import "DPI-C" function int fst_model_out_start(input int unsigned obs_flags,
                                                output int unsigned seq_a,
                                                output int unsigned seq_b,
                                                output int unsigned phase,
                                                output int unsigned flags,
                                                output int unsigned size);
import "DPI-C" function int unsigned fst_model_out_count();
import "DPI-C" function int fst_model_out_a_index();
import "DPI-C" function int unsigned fst_model_retire_max();
import "DPI-C" function int fst_model_out_pixel(input int unsigned number, input int x,
                                                input int y);

// Pixel library
import "DPI-C" function int unsigned fst_model_luma10(input int unsigned pix);
import "DPI-C" function int unsigned fst_model_mode_pixel(input int mode, input int unsigned a,
                                                          input int unsigned b,
                                                          input int unsigned a0,
                                                          input int unsigned b0, input int w);
import "DPI-C" function int unsigned fst_model_overlap(input int unsigned own,
                                                       input int unsigned horiz, input int nh,
                                                       input int unsigned vert, input int nv);
import "DPI-C" function int fst_model_disp_a(input int v, input int unsigned alpha);
import "DPI-C" function int fst_model_disp_b(input int v, input int unsigned alpha);
import "DPI-C" function int unsigned fst_model_fade_weight(input int unsigned alpha,
                                                           input int fade, input int side);

// Projection planner
import "DPI-C" function void fst_model_pair_field(input int index, input int unsigned slot_base,
                                                  input int unsigned pair_flags);
import "DPI-C" function void fst_model_plan_options(input int fade, input int skip_static);
import "DPI-C" function int fst_model_plan_memory(input int unsigned slot_base, input int width,
                                                  input int height, input int unsigned alpha,
                                                  input int policy, input int threshold,
                                                  input int bidir_en, input int cmf_en);
import "DPI-C" function int fst_model_plan_block(input int bx, input int by, output int vx,
                                                 output int vy, output int mode, output int side,
                                                 output int substitute);
import "DPI-C" function int fst_model_plan_block_copy(input int bx, input int by);
import "DPI-C" function int fst_model_plan_row_charge(input int by, input int side);
import "DPI-C" function int fst_model_out_block(input int unsigned number, input int bx,
                                                input int by, output int vx, output int vy,
                                                output int mode, output int side,
                                                output int substitute);
import "DPI-C" function int fst_model_out_block_copy(input int unsigned number, input int bx,
                                                     input int by);

// Motion estimation and post-processing, block paths 0 static, 1 predictors only, 2 step
// search, 3 main path and step search
import "DPI-C" function int fst_model_me_pair(
  input int unsigned a_plane, input int unsigned b_plane, input int pitch,
  input int unsigned bstat, input int bstat_pitch, input int prev_valid,
  input int unsigned prev_fwd, input int unsigned prev_bwd, input int field_pitch,
  input int width, input int height, input int range_x, input int range_y, input int me_thresh,
  input int bidir_en, input int pair_bad);
import "DPI-C" function int fst_model_me_raw(input int field, input int bx, input int by,
                                             output int vx, output int vy, output int sad);
import "DPI-C" function int unsigned fst_model_me_record(input int field, input int bx,
                                                         input int by);
import "DPI-C" function int unsigned fst_model_me_pair_word(input int k);
import "DPI-C" function int fst_model_me_row_candidates(input int field, input int by);
import "DPI-C" function int fst_model_me_path(input int field, input int bx, input int by);

`endif
