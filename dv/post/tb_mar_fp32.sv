module tb_mar_fp32;
  import mar_pkg::*;

  localparam int unsigned AddStages = 4;
  localparam int unsigned MulStages = 5;
  localparam int unsigned CvtStages = 2;
  localparam int unsigned Latency = 5;

  typedef struct {
    logic [7:0]  kind;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
  } vector_t;

  logic clk;
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] sum;
  logic [31:0] mul_a;
  logic [31:0] mul_b;
  logic [31:0] product;
  mar_out_fmt_e fmt;
  logic [31:0] value;
  logic [31:0] converted;

  mar_fp32_add u_add (
      .clk(clk),
      .en ('1),
      .a  (add_a),
      .b  (add_b),
      .sum(sum)
  );

  mar_fp32_mul u_mul (
      .clk    (clk),
      .en     ('1),
      .a      (mul_a),
      .b      (mul_b),
      .product(product)
  );

  mar_fp32_cvt u_cvt (
      .clk   (clk),
      .en    ('1),
      .fmt   (fmt),
      .value (value),
      .result(converted)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vector_t adds[$];
  vector_t muls[$];
  vector_t cvts[$];
  int unsigned errors;
  int unsigned checked;

  task automatic check(string name, vector_t v, logic [31:0] got);
    checked++;
    if (got !== v.expected) begin
      errors++;
      $display("ERROR %s %h %h: got %h expected %h", name, v.a, v.b, got, v.expected);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  initial begin
    string path;
    int fd;
    string text;
    vector_t v;
    int unsigned n;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%c %h %h %h", v.kind, v.a, v.b, v.expected) != 4) continue;
      case (v.kind)
        "A": adds.push_back(v);
        "M": muls.push_back(v);
        "C": cvts.push_back(v);
        default: $fatal(1, "bad vector %s", text);
      endcase
    end
    $fclose(fd);
    n = adds.size();
    if (muls.size() != n || cvts.size() != n || n == 0) $fatal(1, "vector counts differ");

    // one operand set per cycle, every result compared when it leaves its unit
    for (int unsigned i = 0; i < n + Latency + 1; i++) begin
      @(negedge clk);
      if (i >= AddStages && i - AddStages < n) check("add", adds[i-AddStages], sum);
      if (i >= MulStages && i - MulStages < n) check("mul", muls[i-MulStages], product);
      if (i >= CvtStages && i - CvtStages < n) check("cvt", cvts[i-CvtStages], converted);
      if (i < n) begin
        add_a = adds[i].a;
        add_b = adds[i].b;
        mul_a = muls[i].a;
        mul_b = muls[i].b;
        fmt   = mar_out_fmt_e'(cvts[i].a[2:0]);
        value = cvts[i].b;
      end
    end
    if (errors != 0) $fatal(1, "FAIL mar_fp32: %0d errors", errors);
    $display("PASS mar_fp32: %0d results checked against the model", checked);
    $finish;
  end

endmodule
