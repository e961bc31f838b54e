// record coding of the bench, after the specification's step record table

typedef logic [3:0] nibble_q[$];

localparam int PALETTE_PRIMARY_BENCH[4] = '{6, 11, 0, 1};
localparam int PALETTE_SECONDARY_BENCH[4] = '{5, 9, 1, 5};

function automatic void push_bits(inout nibble_q stream, input logic [PES-1:0] bits,
                                  input int count);
  for (int n = 0; n < (count + 3) / 4; n++) stream.push_back(bits[4*n+:4]);
endfunction

// kind 0 picks the shortest, 1 forces raw
function automatic void encode_record(input logic [PES-1:0][3:0] row, input int kind,
                                      input int split, input int low, input int high,
                                      inout nibble_q stream);
  logic [PES-1:0] miss;
  logic [PES-1:0] literal_packed;
  int misses, literals, coded;
  nibble_q literal_nibbles;
  miss = '0;
  literal_packed = '0;
  misses = 0;
  literals = 0;
  for (int pe = 0; pe < PES; pe++) begin
    int palette;
    palette = (pe < split) ? low : high;
    if (row[pe] != 4'(PALETTE_PRIMARY_BENCH[palette])) begin
      miss[pe] = 1'b1;
      if (row[pe] != 4'(PALETTE_SECONDARY_BENCH[palette])) begin
        literal_packed[misses] = 1'b1;
        literal_nibbles.push_back(row[pe]);
        literals++;
      end
      misses++;
    end
  end
  coded = 3 + PES / 4 + (misses + 3) / 4 + literals;
  if (kind == 1 || coded > 3 + PES) begin
    stream.push_back(4'hF);
    stream.push_back(4'hF);
    stream.push_back(4'h0);
    for (int pe = 0; pe < PES; pe++) stream.push_back(row[pe]);
  end else if (misses == 0) begin
    logic [7:0] header;
    header = 8'h80 + 8'(split);
    stream.push_back(header[3:0]);
    stream.push_back(header[7:4]);
    stream.push_back(4'(low) | 4'(high << 2));
  end else begin
    logic [7:0] header;
    header = 8'(split);
    stream.push_back(header[3:0]);
    stream.push_back(header[7:4]);
    stream.push_back(4'(low) | 4'(high << 2));
    push_bits(stream, miss, PES);
    push_bits(stream, literal_packed, misses);
    foreach (literal_nibbles[n]) stream.push_back(literal_nibbles[n]);
  end
endfunction

// independent decoder of one record, by a serial walk over the PEs
function automatic int decode_record(const ref logic [3:0] stream[$], input int start,
                                     output logic [PES-1:0][3:0] row);
  logic [7:0] header;
  int low, high, split, misses, literal_at, mask_at, cursor;
  header = {stream[start+1], stream[start]};
  low = stream[start+2][1:0];
  high = stream[start+2][3:2];
  split = header[6:0];
  if (header == 8'hFF) begin
    for (int pe = 0; pe < PES; pe++) row[pe] = stream[start+3+pe];
    return 3 + PES;
  end
  if (header[7]) begin
    for (int pe = 0; pe < PES; pe++) row[pe] = 4'(PALETTE_PRIMARY_BENCH[(pe<split)?low : high]);
    return 3;
  end
  misses = 0;
  for (int pe = 0; pe < PES; pe++) misses += stream[start+3+pe/4][pe%4];
  mask_at = start + 3 + PES / 4;
  literal_at = mask_at + (misses + 3) / 4;
  cursor = 0;
  misses = 0;
  for (int pe = 0; pe < PES; pe++) begin
    int palette;
    palette = (pe < split) ? low : high;
    if (!stream[start+3+pe/4][pe%4]) begin
      row[pe] = 4'(PALETTE_PRIMARY_BENCH[palette]);
    end else begin
      if (stream[mask_at+misses/4][misses%4]) begin
        row[pe] = stream[literal_at+cursor];
        cursor++;
      end else begin
        row[pe] = 4'(PALETTE_SECONDARY_BENCH[palette]);
      end
      misses++;
    end
  end
  return literal_at + cursor - start;
endfunction
