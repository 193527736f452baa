package skr_match_tb_pkg;

  // MODEL
  import "DPI-C" function int skr_match_model_check(
    input longint query_base,
    input int query_stride,
    input int query_count,
    input longint map_base,
    input int map_count,
    input longint result_base
  );
  import "DPI-C" function int skr_match_model_run(
    input int slot,
    input longint query_base,
    input int query_stride,
    input int query_count,
    input longint map_base,
    input int map_count,
    input longint result_base,
    input int ratio,
    input int num_pe,
    input int num_slots
  );
  import "DPI-C" function int skr_match_model_result_word(
    input int slot,
    input int query,
    input int word
  );
  import "DPI-C" function int skr_match_model_pass_count(input int slot);
  import "DPI-C" function int skr_match_model_pass_first(
    input int slot,
    input int pass
  );
  import "DPI-C" function int skr_match_model_pass_rows(
    input int slot,
    input int pass
  );
  import "DPI-C" function int skr_match_model_burst_count(input int slot);
  import "DPI-C" function int skr_match_model_burst_first(
    input int slot,
    input int burst
  );
  import "DPI-C" function int skr_match_model_burst_beats(
    input int slot,
    input int burst
  );
  import "DPI-C" function int skr_match_model_passed_before(
    input int slot,
    input int results
  );
  import "DPI-C" function int skr_match_model_passes_before(
    input int slot,
    input int results
  );
  import "DPI-C" function longint skr_match_model_array_beats(
    input int slot,
    input int passes
  );
  import "DPI-C" function longint skr_match_model_load_file(
    input string  path,
    input longint addr
  );

  // JOB
  typedef struct {
    longint      query_base;
    int unsigned query_stride;
    int unsigned query_count;
    longint      map_base;
    int unsigned map_count;
    longint      result_base;
    int unsigned ratio;
  } match_job_t;

  function automatic longint query_end(match_job_t job);
    return job.query_base + (longint'(job.query_count) - 1) * job.query_stride + 128;
  endfunction

  function automatic longint map_end(match_job_t job);
    return job.map_base + 128 * longint'(job.map_count);
  endfunction

  function automatic longint result_end(match_job_t job);
    return job.result_base + 16 * longint'(job.query_count);
  endfunction

  function automatic int model_check(match_job_t job);
    return skr_match_model_check(
        job.query_base,
        job.query_stride,
        job.query_count,
        job.map_base,
        job.map_count,
        job.result_base
    );
  endfunction

  function automatic int model_run(int slot, match_job_t job, int num_pe, int num_slots);
    return skr_match_model_run(
        slot,
        job.query_base,
        job.query_stride,
        job.query_count,
        job.map_base,
        job.map_count,
        job.result_base,
        job.ratio,
        num_pe,
        num_slots
    );
  endfunction

  function automatic logic [127:0] model_result(int slot, int query);
    logic [127:0] beat;
    for (int word = 0; word < 4; word++)
    beat[32*word+:32] = skr_match_model_result_word(slot, query, word);
    return beat;
  endfunction

  function automatic string job_text(match_job_t job);
    return $sformatf(
        "Q_BASE 0x%010h stride %0d Q %0d M_BASE 0x%010h N %0d R_BASE 0x%010h R %0d",
        job.query_base,
        job.query_stride,
        job.query_count,
        job.map_base,
        job.map_count,
        job.result_base,
        job.ratio
    );
  endfunction

endpackage
