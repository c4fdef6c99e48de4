// A port's payload as its readers see it, zero while they do not read it
module mutant_port_mask #(
    parameter int unsigned Width = 1
) (
    input  logic             read,
    input  logic [Width-1:0] data,
    output logic [Width-1:0] seen
);

  assign seen = read ? data : '0;

endmodule
