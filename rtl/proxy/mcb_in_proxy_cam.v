// Inbound proxy snoop lookup

module mcb_in_proxy_cam #(
    parameter integer ENTRIES = 128,
    parameter integer GRANT_ENTRIES = 128,
    parameter integer PRESENCE_W = 1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          se_cam_valid,
    input  wire [                  47:0] se_cam_addr,
    input  wire [        ENTRIES*42-1:0] ent_line,
    input  wire [         ENTRIES*2-1:0] ent_link,
    input  wire [        ENTRIES*42-1:0] ent_victim_line,
    input  wire [           ENTRIES-1:0] ent_home,
    input  wire [           ENTRIES-1:0] ent_wb_wait,
    input  wire [           ENTRIES-1:0] ent_wb_home,
    input  wire [           ENTRIES-1:0] ent_victim_busy,
    input  wire [           ENTRIES-1:0] ent_victim_wb,
    input  wire [           ENTRIES-1:0] ent_write_wait,
    input  wire [ENTRIES*PRESENCE_W-1:0] ent_write_clear,
    input  wire                          victim_new_valid,
    input  wire [                  41:0] victim_new_line,
    input  wire [     GRANT_ENTRIES-1:0] grant_valid,
    input  wire [  GRANT_ENTRIES*42-1:0] grant_line,
    input  wire [   GRANT_ENTRIES*2-1:0] grant_link,
    input  wire [                  41:0] offer_line,
    output wire                          offer_lookup_hit,
    output wire                          prx_cam_busy,
    output reg  [        PRESENCE_W-1:0] prx_cam_home,
    output reg  [        PRESENCE_W-1:0] prx_cam_wb,
    output reg  [      PRESENCE_W*7-1:0] prx_cam_wb_entry,
    output reg                           prx_cam_wb_home,
    output reg                           prx_cam_write,
    output reg  [        PRESENCE_W-1:0] prx_cam_write_clear,
    output reg  [        PRESENCE_W-1:0] prx_cam_grant
);

  reg                        valid_s1;
  reg     [            41:0] line_s1;
  reg                        valid_s2;
  reg     [            41:0] line_s2;
  reg                        valid_s3;
  reg     [            41:0] line_s3;

  reg                        busy_s1;
  reg                        busy_q;
  reg     [  PRESENCE_W-1:0] home_s1;
  reg     [  PRESENCE_W-1:0] wb_s1;
  reg     [PRESENCE_W*7-1:0] wb_entry_s1;
  reg                        wb_home_s1;
  reg                        write_s1;
  reg     [  PRESENCE_W-1:0] write_clear_s1;
  reg     [  PRESENCE_W-1:0] grant_s1;

  // Line offset bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       unused_offset = &{1'b0, se_cam_addr[5:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  integer                    i;
  integer                    k;

  // Register the lookup address, and keep it until a take it allows could arrive
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      line_s1  <= 42'd0;
      valid_s2 <= 1'b0;
      line_s2  <= 42'd0;
      valid_s3 <= 1'b0;
      line_s3  <= 42'd0;
    end else begin
      valid_s1 <= se_cam_valid;
      if (se_cam_valid) begin
        line_s1 <= se_cam_addr[47:6];
      end
      valid_s2 <= valid_s1;
      line_s2  <= line_s1;
      valid_s3 <= valid_s2;
      line_s3  <= line_s2;
    end
  end

  // Lookups that saw a WriteBack unpresented
  assign offer_lookup_hit = (valid_s1 && (line_s1 == offer_line)) ||
      (valid_s2 && (line_s2 == offer_line)) || (valid_s3 && (line_s3 == offer_line));

  // Compare against every entry and every grant. The unpresented WriteBacks are reported per
  // sender link, and the snoop engine takes the one whose sender the filter shows present. A
  // link has at most one, because its requesting bridge keeps one request per line until the
  // home's Comp, and the WriteBack stops counting before that Comp is sent. The lowest entry
  // number therefore only breaks a tie that cannot occur.
  always @(*) begin
    busy_s1 = victim_new_valid && (victim_new_line == line_s1);
    home_s1 = {PRESENCE_W{1'b0}};
    wb_s1 = {PRESENCE_W{1'b0}};
    wb_entry_s1 = {(PRESENCE_W * 7) {1'b0}};
    wb_home_s1 = 1'b0;
    write_s1 = 1'b0;
    write_clear_s1 = {PRESENCE_W{1'b0}};
    grant_s1 = {PRESENCE_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ent_line[42*i+:42] == line_s1) begin
        for (k = 0; k < PRESENCE_W; k = k + 1) begin
          if (ent_home[i] && (ent_link[2*i+:2] == k[1:0])) begin
            home_s1[k] = 1'b1;
          end
          if (ent_wb_wait[i] && (ent_link[2*i+:2] == k[1:0])) begin
            wb_s1[k] = 1'b1;
            wb_entry_s1[7*k+:7] = i[6:0];
          end
        end
        wb_home_s1 = wb_home_s1 || ent_wb_home[i];
        write_s1   = write_s1 || ent_write_wait[i];
        if (ent_write_wait[i]) begin
          write_clear_s1 = write_clear_s1 | ent_write_clear[PRESENCE_W*i+:PRESENCE_W];
        end
      end
      if (ent_victim_line[42*i+:42] == line_s1) begin
        busy_s1 = busy_s1 || ent_victim_busy[i];
        wb_home_s1 = wb_home_s1 || ent_victim_wb[i];
      end
    end
    for (i = 0; i < GRANT_ENTRIES; i = i + 1) begin
      for (k = 0; k < PRESENCE_W; k = k + 1) begin
        if (grant_valid[i] && (grant_line[42*i+:42] == line_s1) &&
            (grant_link[2*i+:2] == k[1:0])) begin
          grant_s1[k] = 1'b1;
        end
      end
    end
  end

  // A victim chosen in the cycle the filter answers the same lookup is flagged by the filter
  assign prx_cam_busy = busy_q;

  // Register the answer two cycles after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      prx_cam_home <= {PRESENCE_W{1'b0}};
      prx_cam_wb <= {PRESENCE_W{1'b0}};
      prx_cam_wb_entry <= {(PRESENCE_W * 7) {1'b0}};
      prx_cam_wb_home <= 1'b0;
      prx_cam_write <= 1'b0;
      prx_cam_write_clear <= {PRESENCE_W{1'b0}};
      prx_cam_grant <= {PRESENCE_W{1'b0}};
    end else begin
      busy_q <= valid_s1 && busy_s1;
      prx_cam_home <= valid_s1 ? home_s1 : {PRESENCE_W{1'b0}};
      prx_cam_wb <= valid_s1 ? wb_s1 : {PRESENCE_W{1'b0}};
      prx_cam_wb_entry <= wb_entry_s1;
      prx_cam_wb_home <= valid_s1 && wb_home_s1;
      prx_cam_write <= valid_s1 && write_s1;
      prx_cam_write_clear <= valid_s1 ? write_clear_s1 : {PRESENCE_W{1'b0}};
      prx_cam_grant <= valid_s1 ? grant_s1 : {PRESENCE_W{1'b0}};
    end
  end

endmodule
