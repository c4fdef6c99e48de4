// Host AXI mux with narrow payloads and free clients and host for the prover
module cbg_formal_axi_mux #(
    parameter bit HostRegs = 1'b1,
    parameter int unsigned WriteOrderDepth = 2,
    localparam int unsigned Clients = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [Clients-1:0] client_ar_valid,
    input logic [Clients-1:0] client_r_ready,
    input logic [Clients-1:0] client_aw_valid,
    input logic [        1:0] client_aw_len  [Clients],
    input logic [        6:0] client_aw_id   [Clients],
    input logic [Clients-1:0] client_w_valid,
    input logic [        1:0] client_w_data  [Clients],
    input logic [Clients-1:0] client_w_last,
    input logic [Clients-1:0] client_b_ready,
    input logic               host_ar_ready,
    input logic               host_r_valid,
    input logic [        7:0] host_r_id,
    input logic               host_aw_ready,
    input logic               host_w_ready,
    input logic               host_b_valid,
    input logic [        7:0] host_b_id
);

  typedef struct packed {logic [7:0] id;} ar_t;
  typedef struct packed {logic [7:0] id;} r_t;
  typedef struct packed {
    logic [7:0] id;
    logic [1:0] len;
  } aw_t;
  typedef struct packed {
    logic [1:0] data;
    logic       last;
  } w_t;
  typedef struct packed {logic [7:0] id;} b_t;

  ar_t                client_ar       [Clients];
  logic [Clients-1:0] client_ar_ready;
  logic [Clients-1:0] client_r_valid;
  r_t                 client_r;
  aw_t                client_aw       [Clients];
  logic [Clients-1:0] client_aw_ready;
  w_t                 client_w        [Clients];
  logic [Clients-1:0] client_w_ready;
  logic [Clients-1:0] client_b_valid;
  b_t                 client_b;
  logic               host_ar_valid;
  ar_t                host_ar;
  logic               host_r_ready;
  logic               host_aw_valid;
  aw_t                host_aw;
  logic               host_w_valid;
  w_t                 host_w;
  logic               host_b_ready;

  always_comb begin
    for (int client = 0; client < int'(Clients); client++) begin
      client_ar[client] = '0;
      client_aw[client] = '{id: {1'b0, client_aw_id[client]}, len: client_aw_len[client]};
      client_w[client]  = '{data: client_w_data[client], last: client_w_last[client]};
    end
  end

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cbg_host_axi_mux #(
      .ar_t           (ar_t),
      .r_t            (r_t),
      .aw_t           (aw_t),
      .w_t            (w_t),
      .b_t            (b_t),
      .WriteOrderDepth(WriteOrderDepth),
      .HostRegs       (HostRegs)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_ar_valid(client_ar_valid),
      .client_ar_ready(client_ar_ready),
      .client_ar      (client_ar),
      .client_r_valid (client_r_valid),
      .client_r_ready (client_r_ready),
      .client_r       (client_r),
      .client_aw_valid(client_aw_valid),
      .client_aw_ready(client_aw_ready),
      .client_aw      (client_aw),
      .client_w_valid (client_w_valid),
      .client_w_ready (client_w_ready),
      .client_w       (client_w),
      .client_b_valid (client_b_valid),
      .client_b_ready (client_b_ready),
      .client_b       (client_b),
      .host_ar_valid  (host_ar_valid),
      .host_ar_ready  (host_ar_ready),
      .host_ar        (host_ar),
      .host_r_valid   (host_r_valid),
      .host_r_ready   (host_r_ready),
      .host_r         ('{id: host_r_id}),
      .host_aw_valid  (host_aw_valid),
      .host_aw_ready  (host_aw_ready),
      .host_aw        (host_aw),
      .host_w_valid   (host_w_valid),
      .host_w_ready   (host_w_ready),
      .host_w         (host_w),
      .host_b_valid   (host_b_valid),
      .host_b_ready   (host_b_ready),
      .host_b         ('{id: host_b_id})
  );

  cbg_axi_mux_check #(
      .aw_t      (aw_t),
      .w_t       (w_t),
      .QueueDepth(WriteOrderDepth + 3)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .client_aw_valid(client_aw_valid),
      .client_aw_ready(client_aw_ready),
      .client_aw      (client_aw),
      .client_w_valid (client_w_valid),
      .client_w_ready (client_w_ready),
      .client_w       (client_w),
      .host_aw_valid  (host_aw_valid),
      .host_aw_ready  (host_aw_ready),
      .host_aw        (host_aw),
      .host_w_valid   (host_w_valid),
      .host_w_ready   (host_w_ready),
      .host_w         (host_w)
  );

endmodule
