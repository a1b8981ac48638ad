// =============================================================================
// pmt_ing_header.sv : header checks and binding-table admission
// =============================================================================

module pmt_ing_header
  import pmt_pkg::*;
(
    input logic                          clk,
    input logic                          reset,
    input cfg_network_t                  cfg_network,
    input binding_t                      bindings   [BINDING_ENTRIES],
    input logic                          decide,
    input logic         [MAC_DATA_W-1:0] header     [              8],
    input logic                          vlan_tagged,

    output logic                  admit,
    output ing_event_t            reason,
    output beam_t                 beam,
    output channel_block_t        block,
    output logic           [31:0] seq,
    output logic           [ 3:0] entry,
    output logic           [11:0] vid,
    output logic           [15:0] source
);

  localparam int HEADER_BYTES = 64;
  localparam int TAG_BYTES = 4;
  localparam int IP_WORDS = 10;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_VERSION_IHL = 8'h45;
  localparam logic [15:0] IP_TOTAL_LENGTH = 16'd300;
  localparam logic [15:0] IP_FRAGMENT_MASK = 16'h3FFF;
  localparam logic [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam logic [15:0] UDP_LENGTH = 16'd280;
  localparam logic [15:0] BEAMFORMER_MAGIC = 16'h5046;
  localparam logic [7:0] BEAMFORMER_VERSION = 8'd1;
  localparam logic [15:0] BEAMFORMER_CHANNELS = 16'd256;
  localparam logic [11:0] VID_RESERVED = 12'hFFF;
  localparam int ENTRY_W = $clog2(BINDING_ENTRIES);
  localparam logic [15:0] BEAM_LIMIT = 16'(unsigned'(NUM_BEAMS));
  localparam logic [15:0] BLOCK_LIMIT = 16'(unsigned'(CHANNEL_BLOCKS));
  localparam logic [19:0] ONES_COMPLEMENT_ZERO = 20'hFFFF;

  // ---------------------------------------------------------------------------
  // Stage 1: field extraction
  // ---------------------------------------------------------------------------
  logic [7:0] header_byte[HEADER_BYTES];
  logic [7:0] aligned_byte[HEADER_BYTES-TAG_BYTES];

  always_comb begin
    for (int i = 0; i < HEADER_BYTES; i++) begin
      header_byte[i] = header[i/8][8*(i%8)+:8];
    end
    for (int i = 0; i < HEADER_BYTES - TAG_BYTES; i++) begin
      aligned_byte[i] = vlan_tagged ? header_byte[i+TAG_BYTES] : header_byte[i];
    end
  end

  logic        s1_valid;
  logic [47:0] s1_destination;
  logic [47:0] s1_source;
  logic        s1_vlan_tagged;
  logic [11:0] s1_tag_vid;
  logic [15:0] s1_ethertype;
  logic [ 7:0] s1_version_ihl;
  logic [15:0] s1_total_length;
  logic [15:0] s1_fragment;
  logic [ 7:0] s1_protocol;
  logic [15:0] s1_ip_word        [IP_WORDS];
  logic [31:0] s1_ip_destination;
  logic [15:0] s1_udp_port;
  logic [15:0] s1_udp_length;
  logic [15:0] s1_magic;
  logic [ 7:0] s1_version;
  logic [15:0] s1_beam;
  logic [15:0] s1_block;
  logic [31:0] s1_seq;
  logic [15:0] s1_channels;

  always_ff @(posedge clk) begin
    if (reset) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= decide;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      s1_destination <= {
        header_byte[0],
        header_byte[1],
        header_byte[2],
        header_byte[3],
        header_byte[4],
        header_byte[5]
      };
      s1_source <= {
        header_byte[6],
        header_byte[7],
        header_byte[8],
        header_byte[9],
        header_byte[10],
        header_byte[11]
      };
      s1_vlan_tagged <= vlan_tagged;
      s1_tag_vid <= {header_byte[14][3:0], header_byte[15]};
      s1_ethertype <= {aligned_byte[12], aligned_byte[13]};
      s1_version_ihl <= aligned_byte[14];
      s1_total_length <= {aligned_byte[16], aligned_byte[17]};
      s1_fragment <= {aligned_byte[20], aligned_byte[21]};
      s1_protocol <= aligned_byte[23];
      for (int i = 0; i < IP_WORDS; i++) begin
        s1_ip_word[i] <= {aligned_byte[14+2*i], aligned_byte[15+2*i]};
      end
      s1_ip_destination <= {aligned_byte[30], aligned_byte[31], aligned_byte[32], aligned_byte[33]};
      s1_udp_port <= {aligned_byte[36], aligned_byte[37]};
      s1_udp_length <= {aligned_byte[38], aligned_byte[39]};
      s1_magic <= {aligned_byte[42], aligned_byte[43]};
      s1_version <= aligned_byte[44];
      s1_beam <= {aligned_byte[46], aligned_byte[47]};
      s1_block <= {aligned_byte[48], aligned_byte[49]};
      s1_seq <= {aligned_byte[50], aligned_byte[51], aligned_byte[52], aligned_byte[53]};
      s1_channels <= {aligned_byte[54], aligned_byte[55]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: field checks and checksum halves
  // ---------------------------------------------------------------------------
  logic                  s2_valid;
  logic                  s2_destination_ok;
  logic                  s2_ethertype_ok;
  logic                  s2_vid_ok;
  logic                  s2_ip_header_ok;
  logic                  s2_ip_destination_ok;
  logic                  s2_udp_ok;
  logic                  s2_beamformer_ok;
  logic           [18:0] s2_sum_low;
  logic           [18:0] s2_sum_high;
  logic           [11:0] s2_vid;
  logic           [47:0] s2_source;
  logic           [15:0] s2_beam;
  channel_block_t        s2_block;
  logic           [31:0] s2_seq;

  logic           [11:0] classified_vid;
  logic           [18:0] sum_low;
  logic           [18:0] sum_high;

  // VID 0 is priority-tagged and takes the port VID
  assign classified_vid = (!s1_vlan_tagged || s1_tag_vid == '0) ? cfg_network.port_vid : s1_tag_vid;

  always_comb begin
    sum_low  = '0;
    sum_high = '0;
    for (int i = 0; i < IP_WORDS / 2; i++) begin
      sum_low  = sum_low + 19'(s1_ip_word[i]);
      sum_high = sum_high + 19'(s1_ip_word[i+IP_WORDS/2]);
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_destination_ok <= s1_destination == cfg_network.station_mac;
    s2_ethertype_ok <= s1_ethertype == ETHERTYPE_IPV4;
    s2_vid_ok <= classified_vid != VID_RESERVED;
    s2_ip_header_ok      <= s1_version_ihl == IP_VERSION_IHL && s1_total_length == IP_TOTAL_LENGTH &&
                            (s1_fragment & IP_FRAGMENT_MASK) == '0 && s1_protocol == IP_PROTOCOL_UDP;
    s2_ip_destination_ok <= s1_ip_destination == cfg_network.station_ip;
    s2_udp_ok <= s1_udp_port == cfg_network.udp_port && s1_udp_length == UDP_LENGTH;
    s2_beamformer_ok     <= s1_magic == BEAMFORMER_MAGIC && s1_version == BEAMFORMER_VERSION &&
                            s1_beam < BEAM_LIMIT && s1_block < BLOCK_LIMIT &&
                            s1_channels == BEAMFORMER_CHANNELS;
    s2_sum_low <= sum_low;
    s2_sum_high <= sum_high;
    s2_vid <= classified_vid;
    s2_source <= s1_source;
    s2_beam <= s1_beam;
    s2_block <= channel_block_t'(s1_block);
    s2_seq <= s1_seq;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: checksum and binding comparison
  // ---------------------------------------------------------------------------
  // The folded ones' complement sum is 0xFFFF exactly when the plain sum of the
  // ten words is a nonzero multiple of 0xFFFF, so ten compares replace the fold.
  logic [19:0] checksum_total;
  logic        checksum_ok;

  assign checksum_total = 20'(s2_sum_low) + 20'(s2_sum_high);

  always_comb begin
    checksum_ok = 1'b0;
    for (int j = 1; j <= IP_WORDS; j++) begin
      if (checksum_total == ONES_COMPLEMENT_ZERO * 20'(unsigned'(j))) begin
        checksum_ok = 1'b1;
      end
    end
  end

  logic                                 s3_valid;
  logic                                 s3_destination_ok;
  logic                                 s3_ethertype_ok;
  logic                                 s3_vid_ok;
  logic                                 s3_ip_header_ok;
  logic                                 s3_checksum_ok;
  logic                                 s3_ip_destination_ok;
  logic                                 s3_udp_ok;
  logic                                 s3_beamformer_ok;
  logic           [BINDING_ENTRIES-1:0] s3_match;
  logic           [               11:0] s3_vid;
  logic           [               15:0] s3_source;
  beam_t                                s3_beam;
  channel_block_t                       s3_block;
  logic           [               31:0] s3_seq;

  always_ff @(posedge clk) begin
    if (reset) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_destination_ok    <= s2_destination_ok;
    s3_ethertype_ok      <= s2_ethertype_ok;
    s3_vid_ok            <= s2_vid_ok;
    s3_ip_header_ok      <= s2_ip_header_ok;
    s3_checksum_ok       <= checksum_ok;
    s3_ip_destination_ok <= s2_ip_destination_ok;
    s3_udp_ok            <= s2_udp_ok;
    s3_beamformer_ok     <= s2_beamformer_ok;
    for (int e = 0; e < BINDING_ENTRIES; e++) begin
      s3_match[e] <= bindings[e].valid && bindings[e].vid == s2_vid &&
                     bindings[e].source_mac == s2_source &&
                     16'(bindings[e].beam_first) <= s2_beam && s2_beam <= 16'(bindings[e].beam_last);
    end
    s3_vid    <= s2_vid;
    s3_source <= s2_source[15:0];
    s3_beam   <= beam_t'(s2_beam);
    s3_block  <= s2_block;
    s3_seq    <= s2_seq;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: decision in order of precedence
  // ---------------------------------------------------------------------------
  ing_event_t               first_failure;
  logic       [ENTRY_W-1:0] lowest_match;

  always_comb begin
    if (!s3_destination_ok) begin
      first_failure = ING_DESTINATION_MAC;
    end else if (!s3_ethertype_ok) begin
      first_failure = ING_ETHERTYPE;
    end else if (!s3_vid_ok) begin
      first_failure = ING_VID_RESERVED;
    end else if (!s3_ip_header_ok) begin
      first_failure = ING_IP_HEADER;
    end else if (!s3_checksum_ok) begin
      first_failure = ING_IP_CHECKSUM;
    end else if (!s3_ip_destination_ok) begin
      first_failure = ING_IP_DESTINATION;
    end else if (!s3_udp_ok) begin
      first_failure = ING_UDP;
    end else if (!s3_beamformer_ok) begin
      first_failure = ING_BEAMFORMER_HEADER;
    end else if (s3_match == '0) begin
      first_failure = ING_ADMISSION;
    end else begin
      first_failure = ING_ACCEPTED;
    end
  end

  always_comb begin
    lowest_match = '0;
    for (int e = BINDING_ENTRIES - 1; e >= 0; e--) begin
      if (s3_match[e]) begin
        lowest_match = ENTRY_W'(unsigned'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      admit  <= 1'b0;
      reason <= ING_ACCEPTED;
    end else begin
      admit <= s3_valid && first_failure == ING_ACCEPTED;
      if (s3_valid) begin
        reason <= first_failure;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      entry  <= lowest_match;
      vid    <= s3_vid;
      source <= s3_source;
      beam   <= s3_beam;
      block  <= s3_block;
      seq    <= s3_seq;
    end
  end

endmodule
