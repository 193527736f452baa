// Shared harness of the unit testbenches: model calls, scene set-up and pass counts.
package skr_unit_pkg;

  import skr_pkg::*;

  // MODEL CALLS
  import "DPI-C" function void skr_mem_clear();
  import "DPI-C" function int skr_mem_load_pgm(
    input string path,
    input longint addr,
    input int pitch,
    input int fmt10
  );
  import "DPI-C" function void skr_model_reset();
  import "DPI-C" function void skr_model_reg_write(
    input int offset,
    input int value
  );
  import "DPI-C" function int skr_model_run(
    input int desc_en,
    input int budget_en
  );
  import "DPI-C" function int skr_model_gauss(
    input int octave,
    input int scale,
    input int x,
    input int y
  );
  import "DPI-C" function int skr_model_orientation(
    input  int octave,
    input  int xf,
    input  int yf,
    input  int kf,
    input  int ox,
    input  int oy,
    input  int os,
    output int angles[36]
  );
  import "DPI-C" function int skr_model_descriptor(
    input int octave,
    input int xf,
    input int yf,
    input int kf,
    input int ox,
    input int oy,
    input int os,
    input int angle,
    output byte unsigned bytes[DESC_BYTES]
  );
  import "DPI-C" function int skr_model_refine(
    input int box[125],
    input int x,
    input int y,
    input int level,
    input int octave,
    input int contrast,
    input int edge_ratio,
    output int fields[9]
  );
  import "DPI-C" function void skr_model_cordic_rotate(
    input  int angle,
    output int cs,
    output int sn
  );
  import "DPI-C" function void skr_model_cordic_vector(
    input  int du,
    input  int dv,
    output int magnitude,
    output int angle
  );
  import "DPI-C" function void skr_model_recip(
    input longint a,
    output int y,
    output int p
  );
  import "DPI-C" function void skr_model_rsqrt(
    input longint a,
    output int y,
    output int q
  );

  // SCENES
  localparam longint UNIT_IN_ADDR = 40'h10_0000_0000;
  localparam longint UNIT_RING_ADDR = 40'h20_0000_0000;
  localparam longint UNIT_BASE_ADDR = 40'h30_0000_0000;
  localparam longint UNIT_STAGE_ADDR = 40'h40_0000_0000;
  localparam int UNIT_BASE_PITCH = 4096;
  localparam int UNIT_STAGE_RECORDS = 16384;

  typedef struct {
    string cases_dir;
    string scene;     // name of the .pgm file
    string settings;  // name of the .set file
    int    octaves;
    int    stripe_w;
    int    crop_w;    // 0 keeps the scene's width
    int    crop_h;
    bit    desc_en;
    bit    budget_en;
  } scene_cfg_t;

  // Loads a scene and a settings file into the model, writes the frame
  // registers around them and runs the model. Returns an empty string, or
  // what went wrong.
  function automatic string model_scene(input scene_cfg_t cfg, output int width, output int height);
    string path = {cfg.cases_dir, "/", cfg.scene, ".pgm"};
    string settings = {cfg.cases_dir, "/", cfg.settings, ".set"};
    string line;
    int loaded;
    int pitch;
    int file;
    int offset;
    int value;
    int code;

    width  = 0;
    height = 0;
    skr_mem_clear();
    skr_model_reset();

    // The first load only reads the size, which sets the pitch of the second.
    loaded = skr_mem_load_pgm(path, UNIT_IN_ADDR, 4096, 0);
    if (loaded < 0) return {"cannot load ", path};
    pitch = (((loaded & 'hFFFF) + 15) / 16) * 16;
    if (skr_mem_load_pgm(path, UNIT_IN_ADDR, pitch, 0) != loaded) return {"cannot reload ", path};
    width  = cfg.crop_w > 0 ? cfg.crop_w : (loaded & 'hFFFF);
    height = cfg.crop_h > 0 ? cfg.crop_h : (loaded >> 16);

    file   = $fopen(settings, "r");
    if (file == 0) return {"cannot open ", settings};
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() < 2 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%h %h", offset, value) == 2) skr_model_reg_write(offset, value);
    end
    $fclose(file);

    skr_model_reg_write(int'(REG_OCTAVES), cfg.octaves);
    skr_model_reg_write(int'(REG_IN_ADDR_LO), int'(UNIT_IN_ADDR[31:0]));
    skr_model_reg_write(int'(REG_IN_ADDR_HI), int'(UNIT_IN_ADDR[39:32]));
    skr_model_reg_write(int'(REG_IN_PITCH), pitch);
    skr_model_reg_write(int'(REG_FRAME_SIZE), width | height << 16);
    skr_model_reg_write(int'(REG_FORMAT), 0);
    skr_model_reg_write(int'(REG_STRIPE_W), cfg.stripe_w);
    skr_model_reg_write(int'(REG_RING_BASE_LO), int'(UNIT_RING_ADDR[31:0]));
    skr_model_reg_write(int'(REG_RING_BASE_HI), int'(UNIT_RING_ADDR[39:32]));
    skr_model_reg_write(int'(REG_RING_SIZE), 65535);
    skr_model_reg_write(int'(REG_STAGE_BASE_LO), int'(UNIT_STAGE_ADDR[31:0]));
    skr_model_reg_write(int'(REG_STAGE_BASE_HI), int'(UNIT_STAGE_ADDR[39:32]));
    skr_model_reg_write(int'(REG_STAGE_SIZE), UNIT_STAGE_RECORDS);
    for (int level = 1; level < cfg.octaves; level++) begin
      longint base = UNIT_BASE_ADDR + longint'(level) * 'h100_0000;
      skr_model_reg_write(int'(REG_BASE1_ADDR_LO) + 16 * (level - 1), int'(base[31:0]));
      skr_model_reg_write(int'(REG_BASE1_ADDR_HI) + 16 * (level - 1), int'(base[39:32]));
      skr_model_reg_write(int'(REG_BASE1_PITCH) + 16 * (level - 1), UNIT_BASE_PITCH);
    end

    code = skr_model_run(int'(cfg.desc_en), int'(cfg.budget_en));
    if (code != 0) return $sformatf("model configuration code %0d for %s", code, cfg.scene);
    return "";
  endfunction

  // AXI BURSTS
  // A burst of LEN + 1 beats at ADDR must be aligned to a beat, within the
  // longest burst and inside one 4 KB page.
  function automatic bit axi_burst_legal(input addr_t addr, input int len);
    return addr[3:0] == 0 && len < AXI_MAX_BEATS &&
        (addr >> 12) == ((addr + BEAT_BYTES * (len + 1) - 1) >> 12);
  endfunction

  // PASS COUNTS
  // Every check adds to passed or failed, and report() prints the closing
  // count that the make rules read. The first failures are reported as errors,
  // or as plain lines where the run must go on counting (a negative limit
  // reports every one).
  class skr_unit_tally;
    string name;
    int    passed = 0;
    int    failed = 0;
    int    max_reports;
    bit    as_errors;

    function new(string name, int max_reports = 20, bit as_errors = 1);
      this.name = name;
      this.max_reports = max_reports;
      this.as_errors = as_errors;
    endfunction

    function void pass();
      passed++;
    endfunction

    function void fail(string message);
      failed++;
      if (max_reports >= 0 && failed > max_reports) return;
      if (as_errors) $error("%s: %s", name, message);
      else $display("%s: FAIL %0s", name, message);
    endfunction

    function void report();
      $display("%s: %0d passed, %0d failed", name, passed, failed);
    endfunction
  endclass

endpackage
