`timescale 1ps / 1fs
// Sector link source for the reset X check, idle padding or frames with a valid CRC.
module smp_gls_link #(
    parameter integer LINK     = 0,
    parameter integer ENDCAP   = 0,
    parameter integer PHASE_PS = 0,
    parameter integer ORBIT    = 40
) (
    input             send,
    output reg        lnk_clk,
    output reg [15:0] lnk_data,
    output reg [ 1:0] lnk_charisk
);

  localparam integer NCAND = ENDCAP ? 4 : 2;
  localparam integer WORD_PS = 3125;
  localparam [15:0] WORD_PAD = 16'hC5BC;
  localparam [7:0] K29_7 = 8'hFD;

  // CLOCK
  // Eight words per 25 ns crossing, so the frame grid is fixed in time.
  initial begin
    lnk_clk = 1'b0;
    #(PHASE_PS);
    forever begin
      lnk_clk = 1'b1;
      #(WORD_PS / 2.0);
      lnk_clk = 1'b0;
      #(WORD_PS / 2.0);
    end
  end

  // FRAME CONTENT
  function [7:0] crc8_byte;
    input [7:0] crc;
    input [7:0] data;
    integer i;
    reg [7:0] c;
    begin
      c = crc ^ data;
      for (i = 0; i < 8; i = i + 1) c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
      crc8_byte = c;
    end
  endfunction

  function [15:0] cand_word;
    input integer frame;
    input integer slot;
    reg [31:0] hash;
    begin
      hash = (frame * 32'h9E3779B1) ^ ((LINK * 4 + slot) * 32'h85EBCA77);
      hash = hash ^ (hash >> 13);
      hash = hash * 32'hC2B2AE3D;
      hash = hash ^ (hash >> 16);
      cand_word = hash[15:0];
    end
  endfunction

  reg [15:0] frame_word[0:7];
  reg [ 1:0] frame_k   [0:7];
  integer word_index;
  integer position;
  integer frame;
  integer built = -1;
  integer i;
  reg [7:0] crc;

  task build_frame;
    input integer number;
    begin
      crc = 8'h00;
      for (i = 0; i < NCAND; i = i + 1) begin
        frame_word[i] = cand_word(number, i);
        frame_k[i] = 2'b00;
      end
      frame_word[NCAND] = {cand_word(number, 7) & 16'hF000} | (number % ORBIT);
      frame_k[NCAND] = 2'b00;
      for (i = 0; i <= NCAND; i = i + 1) begin
        crc = crc8_byte(crc, frame_word[i][7:0]);
        crc = crc8_byte(crc, frame_word[i][15:8]);
      end
      frame_word[NCAND+1] = {crc, K29_7};
      frame_k[NCAND+1] = 2'b01;
      for (i = NCAND + 2; i < 8; i = i + 1) begin
        frame_word[i] = WORD_PAD;
        frame_k[i] = 2'b01;
      end
    end
  endtask

  // WORD STREAM
  initial begin
    lnk_data = WORD_PAD;
    lnk_charisk = 2'b01;
  end

  always @(posedge lnk_clk) begin
    word_index = ($time - PHASE_PS + WORD_PS / 2) / WORD_PS;
    position = word_index % 8;
    frame = word_index / 8;
    if (frame != built) begin
      build_frame(frame);
      built = frame;
    end
    if (send) begin
      lnk_data <= frame_word[position];
      lnk_charisk <= frame_k[position];
    end else begin
      lnk_data <= WORD_PAD;
      lnk_charisk <= 2'b01;
    end
  end

endmodule
