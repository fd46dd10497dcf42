// ECC testbench helpers

package hf_ecc_tb_pkg;
  import hf_pkg::*;

  localparam int unsigned GroupW = 8 * HF_DEV_BYTES;
  localparam int unsigned DataGroups = HF_DATA_W / GroupW;
  localparam int unsigned InjectW = HF_DATA_W + HF_CHECK_W;

  typedef logic [31:0] seq_t;

  // One line of the vector file
  typedef struct {
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] user;
    logic [HF_CHECK_W-1:0] remainder;
  } vector_t;

  // Read every vector, stopping the run on a missing or malformed file
  function automatic void load_vectors(input string path, ref vector_t vectors[$]);
    int fd;
    int count;
    int line_no;
    string text;
    vector_t vector;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      if (text.len() <= 1 || text[0] == "#") continue;
      count = $sscanf(text, "%h %h %h", vector.data, vector.user, vector.remainder);
      if (count != 3) $fatal(1, "%s:%0d: malformed vector line", path, line_no);
      vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "no vectors in %s", path);
  endfunction

  // Return codeword group d (devices 0 to 7 data, 8 and 9 check)
  function automatic logic [GroupW-1:0] code_group(
      input logic [HF_DATA_W-1:0] data, input logic [HF_CHECK_W-1:0] check, input int unsigned dev);
    if (dev < DataGroups) return data[dev*GroupW+:GroupW];
    return check[(dev-DataGroups)*GroupW+:GroupW];
  endfunction

  // Draw random wide values
  function automatic logic [HF_DATA_W-1:0] random_data();
    logic [HF_DATA_W-1:0] value;
    for (int unsigned word = 0; word < HF_DATA_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [HF_CHECK_W-1:0] random_check();
    logic [HF_CHECK_W-1:0] value;
    for (int unsigned word = 0; word < HF_CHECK_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Draw an error pattern of a few bits, a few bytes or a whole device
  function automatic logic [InjectW-1:0] random_inject();
    logic [InjectW-1:0] value;
    int unsigned dev;
    value = '0;
    case ($urandom_range(
        3
    ))
      0: begin
        repeat ($urandom_range(1, 4)) value[$urandom_range(InjectW-1)] = 1'b1;
      end
      1: begin
        repeat ($urandom_range(1, 8)) value[$urandom_range(InjectW/8-1)*8+:8] = 8'($urandom());
      end
      2: begin
        dev = $urandom_range(HF_DEVICES - 1);
        value[dev*GroupW+:GroupW] = {$urandom(), $urandom()};
      end
      default: value = {random_check(), random_data()};
    endcase
    return value;
  endfunction

  // Draw a layout over every mode and device
  function automatic hf_layout_t random_layout();
    hf_layout_t layout;
    case ($urandom_range(
        2
    ))
      0: layout.mode = HF_LAYOUT_NORMAL;
      1: layout.mode = HF_LAYOUT_DEGRADED;
      default: layout.mode = HF_LAYOUT_SPARED;
    endcase
    layout.dev = HF_DEV_W'($urandom_range(HF_DEVICES - 1));
    return layout;
  endfunction

  // Draw valid for the current traffic pattern
  function automatic bit draw_valid(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
