// kn_dist_rsp under the gate-level reset check, read-line lane or, with
// KN_GLS_ACK_LANE defined, acknowledgement lane: idle, then one flit from each
// slice to the other slice's port
`timescale 1ns / 1ps

module kn_gls_unit (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [1023:0] control_o,
    output logic          done_o,
    output int            errors_o
);

  import kn_pkg::*;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumSlices = 2;
  // Entry of the lane, written out because Icarus cannot read the functions of
  // the distribution package
`ifdef KN_GLS_ACK_LANE
  localparam string Block = "kn_dist_rsp_ack";
  localparam int unsigned Width = KN_WTRK_W + $bits(kn_resp_e) + KN_BUSER_W;
`else
  localparam string Block = "kn_dist_rsp";
  localparam int unsigned Width = KN_ROB_W + $bits(kn_resp_e) + KN_DATA_W;
`endif
  localparam int unsigned IdleCycles = 100;
  localparam int unsigned WaitCycles = 20;

  logic [NumSlices-1:0] slice_valid;
  logic [NumSlices-1:0][KN_PORT_W-1:0] slice_port;
  logic [NumSlices-1:0][Width-1:0] slice_data;
  logic [NumSlices-1:0][NumPorts-1:0] credit;
  logic [NumPorts-1:0] port_valid;
  logic [NumSlices*NumPorts-1:0] credit_flat;
  logic [NumPorts-1:0][Width-1:0] port_data;
  int delivered[NumPorts];
  int credits[NumSlices];

  // Byte pattern that names the sending slice
  function automatic logic [Width-1:0] pattern(int slice);
    return Width'({(Width / 8 + 1) {8'hA0 | 8'(slice)}});
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    slice_valid = '0;
    slice_port = '0;
    slice_data = '0;
  end

  // The netlist is synthesized with the layout build's sizes
  kn_dist_rsp u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_rsp_valid_i (slice_valid),
      .slice_rsp_port_i  (slice_port),
      .slice_rsp_data_i  (slice_data),
      .rsp_slice_credit_o(credit),
      .rsp_port_valid_o  (port_valid),
      .rsp_port_data_o   (port_data)
  );

  assign control_o   = 1024'({credit, port_valid});
  assign credit_flat = credit;

  // Each delivered flit must carry the pattern its slice sent
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (port_valid[port] === 1'b1) begin
          delivered[port]++;
          if (port_data[port] !== pattern(1 - port)) begin
            $display("GLS ERROR: port %0d received %h", port, port_data[port]);
            errors_o++;
          end
        end
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int port = 0; port < NumPorts; port++) begin
          credits[slice] += int'(credit_flat[slice*NumPorts+port] === 1'b1);
        end
      end
    end
  end

  initial begin
    for (int port = 0; port < NumPorts; port++) delivered[port] = 0;
    for (int slice = 0; slice < NumSlices; slice++) credits[slice] = 0;
    // The netlist must be the one built for this lane
    if ($bits(u_dut.rsp_port_data_o) != NumPorts * Width) begin
      $display("GLS ERROR: netlist entries of %0d bits, expected %0d", $bits(u_dut.rsp_port_data_o)
               / NumPorts, Width);
      errors_o++;
    end
    @(posedge rst_ni);
    repeat (IdleCycles) @(posedge clk_i);
    if (port_valid !== '0 || credit !== '0) begin
      $display("GLS ERROR: valid %b, credits %b while idle", port_valid, credit);
      errors_o++;
    end

    // Slice s sends to port 1 - s
    @(negedge clk_i);
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_valid[slice] = 1'b1;
      slice_port[slice]  = KN_PORT_W'(NumPorts - 1 - slice);
      slice_data[slice]  = pattern(slice);
    end
    @(negedge clk_i) slice_valid = '0;
    repeat (WaitCycles) @(posedge clk_i);

    for (int port = 0; port < NumPorts; port++) begin
      if (delivered[port] != 1) begin
        $display("GLS ERROR: port %0d got %0d flits, expected 1", port, delivered[port]);
        errors_o++;
      end
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (credits[slice] != 1) begin
        $display("GLS ERROR: slice %0d got %0d credits back, expected 1", slice, credits[slice]);
        errors_o++;
      end
    end
    $display("%s: %0d and %0d flits delivered", Block, delivered[0], delivered[1]);
    done_o = 1'b1;
  end

endmodule
