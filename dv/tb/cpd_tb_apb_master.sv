// =============================================================================
// cpd_tb_apb_master.sv : APB4 master and register-script player
// =============================================================================

module cpd_tb_apb_master
  import cpd_pkg::*;
(
    input  logic                  clk,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [          31:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [          31:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  localparam int unsigned WaitLimit = 64;

  int unsigned     errors = 0;
  int unsigned     accesses = 0;
  longint unsigned defines      [string];

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  function automatic void fail(string message);
    $display("FAIL t=%0d apb: %s", $time, message);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Register header
  // ---------------------------------------------------------------------------

  // Strips parentheses and C integer suffixes, then reads hex or decimal
  function automatic bit parse_number(string text, output longint unsigned value);
    string clean = "";
    for (int c = 0; c < text.len(); c++) begin
      if (text[c] != "(" && text[c] != ")") clean = {clean, text.substr(c, c)};
    end
    while (clean.len() > 0 && (clean[clean.len()-1] == "u" || clean[clean.len()-1] == "U" ||
                               clean[clean.len()-1] == "l" || clean[clean.len()-1] == "L")) begin
      clean = clean.substr(0, clean.len() - 2);
    end
    if (clean.len() == 0) return 0;
    if (clean.len() > 2 && clean[0] == "0" && (clean[1] == "x" || clean[1] == "X")) begin
      clean = clean.substr(2, clean.len() - 1);
      for (int c = 0; c < clean.len(); c++) begin
        if (!((clean[c] >= "0" && clean[c] <= "9") || (clean[c] >= "a" && clean[c] <= "f") ||
              (clean[c] >= "A" && clean[c] <= "F")))
          return 0;
      end
      value = clean.atohex();
      return 1;
    end
    for (int c = 0; c < clean.len(); c++) begin
      if (clean[c] < "0" || clean[c] > "9") return 0;
    end
    value = clean.atoi();
    return 1;
  endfunction

  // Values that are expressions are left out, the testbench needs none of them
  task automatic load_header(string path);
    int              file;
    string           line;
    string           keyword;
    string           name;
    string           text;
    string           rest;
    longint unsigned value;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open register header %s", path));
      return;
    end
    // Only "#define NAME number" with nothing but a comment after it
    forever begin
      if ($fgets(line, file) == 0) break;
      keyword = "";
      name = "";
      text = "";
      rest = "";
      void'($sscanf(line, "%s %s %s %s", keyword, name, text, rest));
      if (keyword == "#define" && name.len() > 0 && text.len() > 0 &&
          (rest.len() == 0 || rest[0] == "/")) begin
        if (parse_number(text, value)) defines[name] = value;
      end
    end
    $fclose(file);
    $display("apb: %0d register header values from %s", defines.num(), path);
  endtask

  function automatic longint unsigned lookup(string name);
    if (!defines.exists(name)) begin
      fail($sformatf("register header has no %s", name));
      return 0;
    end
    return defines[name];
  endfunction

  function automatic bit known(string name);
    return defines.exists(name);
  endfunction

  // A script token is a header name or a hex number, with or without 0x
  function automatic longint unsigned token_value(string token);
    longint unsigned value;
    if (defines.exists(token)) return defines[token];
    if (token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X")) begin
      if (parse_number(token, value)) return value;
    end else if (parse_number({"0x", token}, value)) begin
      return value;
    end
    fail($sformatf("script token %s is neither a header name nor a number", token));
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------

  // Outputs change one step after the clock edge, so they never race the
  // slave's flops. A call right after a reset edge puts the setup phase in the
  // first cycle after the reset.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic error);
    int unsigned waits = 0;

    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'($urandom);
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) begin
      if ($isunknown(pready)) fail($sformatf("PREADY unknown at %h", addr));
      waits++;
      if (waits > WaitLimit) begin
        fail($sformatf("no PREADY within %0d clocks at %h", WaitLimit, addr));
        break;
      end
      @(posedge clk);
    end
    rdata = prdata;
    error = pslverr;
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = APB_ADDR_W'($urandom);
    pwdata  = 32'($urandom);
    accesses++;
  endtask

  task automatic write(input longint unsigned addr, input longint unsigned data,
                       input bit expect_error = 0);
    logic [31:0] rdata;
    logic        error;
    transfer(1'b1, APB_ADDR_W'(addr), 32'(data), 4'hf, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("write %h <= %h: PSLVERR %b, expected %b", addr, data, error, expect_error));
    end
  endtask

  task automatic read(input longint unsigned addr, output logic [31:0] data,
                      input bit expect_error = 0);
    logic error;
    transfer(1'b0, APB_ADDR_W'(addr), '0, '0, data, error);
    if (error !== expect_error) begin
      fail($sformatf("read %h: PSLVERR %b, expected %b", addr, error, expect_error));
    end
  endtask

  task automatic read_check(input longint unsigned addr, input longint unsigned expected,
                            input longint unsigned mask, input bit expect_error = 0);
    logic [31:0] data;
    read(addr, data, expect_error);
    if (((data ^ 32'(expected)) & 32'(mask)) != 0) begin
      fail($sformatf("read %h = %h, expected %h mask %h", addr, data, expected, mask));
    end
  endtask

  // Both signed 16-bit halves within tolerance of the expected halves
  task automatic read_near(input longint unsigned addr, input longint unsigned expected,
                           input longint unsigned tolerance);
    logic        [31:0] data;
    logic        [31:0] target;
    int                 seen;
    int                 wanted;
    int                 distance;

    read(addr, data);
    target = 32'(expected);
    $display("read %h = %h (%0d, %0d), near %h (%0d, %0d) within %0d per half", addr, data,
             int'($signed(data[15:0])), int'($signed(data[31:16])), target,
             int'($signed(target[15:0])), int'($signed(target[31:16])), tolerance);
    for (int half = 0; half < 2; half++) begin
      seen     = int'($signed(data[16*half+:16]));
      wanted   = int'($signed(target[16*half+:16]));
      distance = (seen > wanted) ? seen - wanted : wanted - seen;
      if (distance > int'(tolerance)) begin
        fail($sformatf("read %h = %h: half %0d is %0d, expected %0d within %0d", addr, data, half,
                       seen, wanted, tolerance));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register script
  // ---------------------------------------------------------------------------

  // Lines: W addr data, R addr expected mask, RN addr expected tolerance (each signed
  // 16-bit half), WE addr data and RE addr (PSLVERR expected), # comment. Tokens are
  // header names or hex numbers.
  task automatic play_script(string path);
    int    file;
    int    line_number = 0;
    int    fields;
    string line;
    string command;
    string first;
    string second;
    string third;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open register script %s", path));
      return;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      line_number++;
      command = "";
      first   = "";
      second  = "";
      third   = "";
      void'($sscanf(line, "%s %s %s %s", command, first, second, third));
      if (command.len() == 0 || command[0] == "#") continue;
      fields = 1 + (first.len() > 0) + (second.len() > 0) + (third.len() > 0);
      case (command)
        "W": begin
          if (fields < 3) fail($sformatf("%s:%0d: W needs address and data", path, line_number));
          else write(token_value(first), token_value(second));
        end
        "WE": begin
          if (fields < 3) fail($sformatf("%s:%0d: WE needs address and data", path, line_number));
          else write(token_value(first), token_value(second), 1);
        end
        "R": begin
          if (fields < 4)
            fail($sformatf("%s:%0d: R needs address, value, mask", path, line_number));
          else read_check(token_value(first), token_value(second), token_value(third));
        end
        "RN": begin
          if (fields < 4)
            fail($sformatf("%s:%0d: RN needs address, value, tolerance", path, line_number));
          else read_near(token_value(first), token_value(second), token_value(third));
        end
        "RE": begin
          if (fields < 2) fail($sformatf("%s:%0d: RE needs an address", path, line_number));
          else read_check(token_value(first), 0, 0, 1);
        end
        default: fail($sformatf("%s:%0d: unknown command %s", path, line_number, command));
      endcase
    end
    $fclose(file);
  endtask

endmodule
