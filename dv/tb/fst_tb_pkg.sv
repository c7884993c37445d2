// Testbench classes and tests
package fst_tb_pkg;
  import fst_pkg::*;
  import fst_tb_log_pkg::*;

  `include "fst_model_dpi.svh"
  `include "fst_axil_driver.svh"
  `include "fst_axi_mem.svh"
  `include "fst_axis_sink.svh"
  `include "fst_model_link.svh"
  `include "fst_scoreboard.svh"
  `include "fst_env.svh"
  `include "fst_tests.svh"
  `include "fst_tests_video.svh"
  `include "fst_tests_me.svh"

  // Test names as given with +TEST
  function automatic fst_test create_test(string name, fst_env env);
    fst_test_reg_reset reg_reset;
    fst_test_reg_rw reg_rw;
    fst_test_reg_w1c reg_w1c;
    fst_test_reg_unmapped reg_unmapped;
    fst_test_queue_full queue_full;
    fst_test_post_reject post_reject;
    fst_test_out_commit out_commit;
    fst_test_sched sched;
    fst_test_late_frame late_frame;
    fst_test_pts pts;
    fst_test_frame_settings frame_settings;
    fst_test_size_change size_change;
    fst_test_reset_traffic reset_traffic;
    fst_test_stress stress;
    fst_test_decerr_outside decerr_outside;
    fst_test_bus_error bus_error;
    fst_test_perf perf;
    fst_test_reg_split reg_split;
    fst_test_mode_policy mode_policy;
    fst_test_buffer_reuse buffer_reuse;
    fst_test_counters counters;
    fst_test_reg_random reg_random;
    fst_test_status_busy status_busy;
    case (name)
      "status_busy": begin
        status_busy = new(name, env);
        return status_busy;
      end
      "reg_reset": begin
        reg_reset = new(name, env);
        return reg_reset;
      end
      "reg_rw": begin
        reg_rw = new(name, env);
        return reg_rw;
      end
      "reg_w1c": begin
        reg_w1c = new(name, env);
        return reg_w1c;
      end
      "reg_unmapped": begin
        reg_unmapped = new(name, env);
        return reg_unmapped;
      end
      "queue_full": begin
        queue_full = new(name, env);
        return queue_full;
      end
      "post_reject": begin
        post_reject = new(name, env);
        return post_reject;
      end
      "out_commit": begin
        out_commit = new(name, env);
        return out_commit;
      end
      "sched_24": begin
        sched = new(name, env, 3750, 192, 96, 6);
        return sched;
      end
      "sched_25": begin
        sched = new(name, env, 3600, 160, 64, 7);
        return sched;
      end
      "sched_30": begin
        sched = new(name, env, 3000, 128, 96, 7);
        return sched;
      end
      "sched_50": begin
        sched = new(name, env, 1800, 128, 64, 10);
        return sched;
      end
      "sched_60": begin
        sched = new(name, env, 1500, 144, 64, 12);
        return sched;
      end
      "late_frame": begin
        late_frame = new(name, env);
        return late_frame;
      end
      "pts_wrap", "pts_discont", "pts_backward": begin
        pts = new(name, env, name.substr(4, name.len() - 1));
        return pts;
      end
      "frame_settings": begin
        frame_settings = new(name, env);
        return frame_settings;
      end
      "size_change": begin
        size_change = new(name, env);
        return size_change;
      end
      "reset_traffic": begin
        reset_traffic = new(name, env);
        return reset_traffic;
      end
      "stream_stress": begin
        stress = new(name, env);
        return stress;
      end
      "decerr_outside": begin
        decerr_outside = new(name, env);
        return decerr_outside;
      end
      "reg_random": begin
        reg_random = new(name, env);
        return reg_random;
      end
      "mode_policy": begin
        mode_policy = new(name, env);
        return mode_policy;
      end
      "buffer_reuse": begin
        buffer_reuse = new(name, env);
        return buffer_reuse;
      end
      "counters": begin
        counters = new(name, env);
        return counters;
      end
      "tile_error", "tile_once_error", "ingest_error", "prev_error", "write_error": begin
        bus_error = new(name, env, name.substr(0, name.len() - 7));
        return bus_error;
      end
      "reg_split": begin
        reg_split = new(name, env);
        return reg_split;
      end
      "perf_4k": begin
        perf = new(name, env);
        return perf;
      end
      "blend_24_320", "blend_60_320", "blend_24_640", "blend_60_640": begin
        fst_test_video_blend blend = new(name, env);
        return blend;
      end
      "ingest_still_320", "ingest_still_640", "ingest_pan_320", "ingest_pan_640",
          "ingest_scene_cut_320", "ingest_scene_cut_640": begin
        fst_test_video_ingest ingest = new(name, env);
        return ingest;
      end
      "pause": begin
        fst_test_video_pause pause = new(name, env);
        return pause;
      end
      "buffer_reuse_16k": begin
        fst_test_video_reuse reuse = new(name, env);
        return reuse;
      end
      "pts_gap": begin
        fst_test_video_pts_gap pts_gap = new(name, env);
        return pts_gap;
      end
      "perf_me_4k", "perf_4k_vec": begin
        fst_test_perf_me perf_me = new(name, env);
        return perf_me;
      end
      default: begin
        fst_test_me me;
        if (name.len() < 4 || name.substr(0, 2) != "me_") return null;
        me = new(name, env);
        return me;
      end
    endcase
  endfunction
endpackage
