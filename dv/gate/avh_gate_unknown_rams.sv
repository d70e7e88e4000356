// Macro contents and read data set to unknown after the models' random start.

module avh_gate_unknown_ram_64x256;
  timeunit 1ns; timeprecision 1ps;
  initial begin
    #0.01;
    foreach (fakeram7_64x256.mem[word]) fakeram7_64x256.mem[word] = 'x;
    fakeram7_64x256.rd_out = 'x;
  end
endmodule

module avh_gate_unknown_ram_256x64;
  timeunit 1ns; timeprecision 1ps;
  initial begin
    #0.01;
    foreach (fakeram_256x64.mem[word]) fakeram_256x64.mem[word] = 'x;
    fakeram_256x64.rd_out = 'x;
  end
endmodule

module avh_gate_unknown_regfile_128x64;
  timeunit 1ns; timeprecision 1ps;
  initial begin
    #0.01;
    foreach (fakeregfile_128x64.mem[word]) fakeregfile_128x64.mem[word] = 'x;
    fakeregfile_128x64.rdata_out = 'x;
  end
endmodule
