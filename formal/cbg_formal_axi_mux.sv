// Host AXI mux with narrow payloads and free clients and host for the prover,
// once wired (form 0) and once with its host registers (form 1)
module cbg_formal_axi_mux #(
    parameter int unsigned WriteOrderDepth = 2,
    localparam int unsigned Clients = 2,
    localparam int unsigned Forms = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [Forms-1:0][Clients-1:0]      client_ar_valid,
    input logic [Forms-1:0][Clients-1:0]      client_r_ready,
    input logic [Forms-1:0][Clients-1:0]      client_aw_valid,
    input logic [Forms-1:0][Clients-1:0][1:0] client_aw_len,
    input logic [Forms-1:0][Clients-1:0][6:0] client_aw_id,
    input logic [Forms-1:0][Clients-1:0]      client_w_valid,
    input logic [Forms-1:0][Clients-1:0][1:0] client_w_data,
    input logic [Forms-1:0][Clients-1:0]      client_w_last,
    input logic [Forms-1:0][Clients-1:0]      client_b_ready,
    input logic [Forms-1:0]                   host_ar_ready,
    input logic [Forms-1:0]                   host_r_valid,
    input logic [Forms-1:0][        7:0]      host_r_id,
    input logic [Forms-1:0]                   host_aw_ready,
    input logic [Forms-1:0]                   host_w_ready,
    input logic [Forms-1:0]                   host_b_valid,
    input logic [Forms-1:0][        7:0]      host_b_id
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

  cbg_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar form = 0; form < int'(Forms); form++) begin : g_form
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
        client_aw[client] = '{
            id: {1'b0, client_aw_id[form][client]},
            len: client_aw_len[form][client]
        };
        client_w[client] = '{
            data: client_w_data[form][client],
            last: client_w_last[form][client]
        };
      end
    end

    cbg_host_axi_mux #(
        .ar_t           (ar_t),
        .r_t            (r_t),
        .aw_t           (aw_t),
        .w_t            (w_t),
        .b_t            (b_t),
        .WriteOrderDepth(WriteOrderDepth),
        .HostRegs       (form == 1)
    ) u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .client_ar_valid(client_ar_valid[form]),
        .client_ar_ready(client_ar_ready),
        .client_ar      (client_ar),
        .client_r_valid (client_r_valid),
        .client_r_ready (client_r_ready[form]),
        .client_r       (client_r),
        .client_ar_room (),
        .client_aw_valid(client_aw_valid[form]),
        .client_aw_ready(client_aw_ready),
        .client_aw      (client_aw),
        .client_w_valid (client_w_valid[form]),
        .client_w_ready (client_w_ready),
        .client_w       (client_w),
        .client_b_valid (client_b_valid),
        .client_b_ready (client_b_ready[form]),
        .client_b       (client_b),
        .host_ar_valid  (host_ar_valid),
        .host_ar_ready  (host_ar_ready[form]),
        .host_ar        (host_ar),
        .host_r_valid   (host_r_valid[form]),
        .host_r_ready   (host_r_ready),
        .host_r         ('{id: host_r_id[form]}),
        .host_aw_valid  (host_aw_valid),
        .host_aw_ready  (host_aw_ready[form]),
        .host_aw        (host_aw),
        .host_w_valid   (host_w_valid),
        .host_w_ready   (host_w_ready[form]),
        .host_w         (host_w),
        .host_b_valid   (host_b_valid[form]),
        .host_b_ready   (host_b_ready),
        .host_b         ('{id: host_b_id[form]})
    );

    cbg_axi_mux_check #(
        .aw_t      (aw_t),
        .w_t       (w_t),
        .QueueDepth(WriteOrderDepth + 3),
        .Wired     (form == 0)
    ) u_check (
        .clk            (clk),
        .rst_n          (rst_n),
        .client_aw_valid(client_aw_valid[form]),
        .client_aw_ready(client_aw_ready),
        .client_aw      (client_aw),
        .client_w_valid (client_w_valid[form]),
        .client_w_ready (client_w_ready),
        .client_w       (client_w),
        .host_aw_valid  (host_aw_valid),
        .host_aw_ready  (host_aw_ready[form]),
        .host_aw        (host_aw),
        .host_w_valid   (host_w_valid),
        .host_w_ready   (host_w_ready[form]),
        .host_w         (host_w)
    );
  end

endmodule
