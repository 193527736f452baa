package skr_tb_pkg;

  // MODEL
  import "DPI-C" function void skr_model_reset();
  import "DPI-C" function void skr_model_reg_write(
    input int offset,
    input int value
  );
  import "DPI-C" function void skr_model_set_candidate_records(input int enable);
  import "DPI-C" function void skr_model_set_idle_host(input int enable);
  import "DPI-C" function int skr_model_run(
    input int desc_en,
    input int budget_en
  );
  import "DPI-C" function int skr_model_record_count();
  import "DPI-C" function int skr_model_record_word(
    input int index,
    input int word
  );
  import "DPI-C" function int skr_model_record_stripe(input int index);
  import "DPI-C" function int skr_model_record_octave(input int index);
  import "DPI-C" function int skr_model_record_stage_index(input int index);
  import "DPI-C" function int skr_model_pass_records(input int octave);
  import "DPI-C" function int skr_model_stage_full();
  import "DPI-C" function int skr_model_build(
    input int desc_en,
    input int budget_en
  );
  import "DPI-C" function int skr_model_counter(input int offset);
  import "DPI-C" function int skr_model_pass_counter(
    input int octave,
    input int offset
  );
  import "DPI-C" function int skr_model_counter_known(input int offset);
  import "DPI-C" function int skr_model_last_counter(input int offset);
  import "DPI-C" function int skr_model_mapped(input int offset);
  import "DPI-C" function int skr_model_base(
    input int octave,
    input int x,
    input int y
  );

endpackage
