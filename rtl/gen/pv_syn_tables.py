#!/usr/bin/env python3
"""Write rtl/pv_syn_tables_pkg.sv, the CAVLC code tables of H.264 clause 9.2."""
import shutil
import subprocess
from pathlib import Path

# Table 9-5, coeff_token lengths and codes by nC class, index 4 * TotalCoeff + TrailingOnes
CT_LEN = [
    [1, 0, 0, 0, 6, 2, 0, 0, 8, 6, 3, 0, 9, 8, 7, 5, 10, 9, 8, 6, 11, 10, 9, 7, 13, 11, 10, 8,
     13, 13, 11, 9, 13, 13, 13, 10, 14, 14, 13, 11, 14, 14, 14, 13, 15, 15, 14, 14, 15, 15, 15, 14,
     16, 15, 15, 15, 16, 16, 16, 15, 16, 16, 16, 16, 16, 16, 16, 16],
    [2, 0, 0, 0, 6, 2, 0, 0, 6, 5, 3, 0, 7, 6, 6, 4, 8, 6, 6, 4, 8, 7, 7, 5, 9, 8, 8, 6,
     11, 9, 9, 6, 11, 11, 11, 7, 12, 11, 11, 9, 12, 12, 12, 11, 12, 12, 12, 11, 13, 13, 13, 12,
     13, 13, 13, 13, 13, 14, 13, 13, 14, 14, 14, 13, 14, 14, 14, 14],
    [4, 0, 0, 0, 6, 4, 0, 0, 6, 5, 4, 0, 6, 5, 5, 4, 7, 5, 5, 4, 7, 5, 5, 4, 7, 6, 6, 4,
     7, 6, 6, 4, 8, 7, 7, 5, 8, 8, 7, 6, 9, 8, 8, 7, 9, 9, 8, 8, 9, 9, 9, 8,
     10, 9, 9, 9, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10],
    [6, 0, 0, 0] + [6] * 64,
]
CT_CODE = [
    [1, 0, 0, 0, 5, 1, 0, 0, 7, 4, 1, 0, 7, 6, 5, 3, 7, 6, 5, 3, 7, 6, 5, 4, 15, 6, 5, 4,
     11, 14, 5, 4, 8, 10, 13, 4, 15, 14, 9, 4, 11, 10, 13, 12, 15, 14, 9, 12, 11, 10, 13, 8,
     15, 1, 9, 12, 11, 14, 13, 8, 7, 10, 9, 12, 4, 6, 5, 8],
    [3, 0, 0, 0, 11, 2, 0, 0, 7, 7, 3, 0, 7, 10, 9, 5, 7, 6, 5, 4, 4, 6, 5, 6, 7, 6, 5, 8,
     15, 6, 5, 4, 11, 14, 13, 4, 15, 10, 9, 4, 11, 14, 13, 12, 8, 10, 9, 8, 15, 14, 13, 12,
     11, 10, 9, 12, 7, 11, 6, 8, 9, 8, 10, 1, 7, 6, 5, 4],
    [15, 0, 0, 0, 15, 14, 0, 0, 11, 15, 13, 0, 8, 12, 14, 12, 15, 10, 11, 11, 11, 8, 9, 10,
     9, 14, 13, 9, 8, 10, 9, 8, 15, 14, 13, 13, 11, 14, 10, 12, 15, 10, 13, 12, 11, 14, 9, 12,
     8, 10, 13, 8, 13, 7, 9, 12, 9, 12, 11, 10, 5, 8, 7, 6, 1, 4, 3, 2],
    [3, 0, 0, 0, 0, 1, 0, 0, 4, 5, 6, 0] + list(range(8, 64)),
]
# Chroma DC 4:2:0 coeff_token, index 4 * TotalCoeff + TrailingOnes
CDC_LEN = [2, 0, 0, 0, 6, 1, 0, 0, 6, 6, 3, 0, 6, 7, 7, 6, 6, 8, 8, 7]
CDC_CODE = [1, 0, 0, 0, 7, 1, 0, 0, 4, 6, 1, 0, 3, 3, 2, 5, 2, 3, 2, 0]
# Table 9-7 and 9-8, total_zeros by TotalCoeff - 1
TZ_LEN = [
    [1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9], [3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6],
    [4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6], [5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5],
    [4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5], [6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6],
    [6, 5, 3, 3, 3, 2, 3, 4, 3, 6], [6, 4, 5, 3, 2, 2, 3, 3, 6], [6, 6, 4, 2, 2, 3, 2, 5],
    [5, 5, 3, 2, 2, 2, 4], [4, 4, 3, 3, 1, 3], [4, 4, 2, 1, 3], [3, 3, 1, 2], [2, 2, 1], [1, 1],
]
TZ_CODE = [
    [1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1], [7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0],
    [5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0], [3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0],
    [5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0], [1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0],
    [1, 1, 5, 4, 3, 3, 2, 1, 1, 0], [1, 1, 1, 3, 3, 2, 2, 1, 0], [1, 0, 1, 3, 2, 1, 1, 1],
    [1, 0, 1, 3, 2, 1, 1], [0, 1, 1, 2, 1, 3], [0, 1, 1, 1, 1], [0, 1, 1, 1], [0, 1, 1], [0, 1],
]
CTZ_LEN = [[1, 2, 3, 3], [1, 2, 2], [1, 1]]
CTZ_CODE = [[1, 1, 1, 0], [1, 1, 0], [1, 0]]
# Table 9-10, run_before by min(zerosLeft, 7) - 1
RB_LEN = [[1, 1], [1, 2, 2], [2, 2, 2, 2], [2, 2, 2, 3, 3], [2, 2, 3, 3, 3, 3],
          [2, 3, 3, 3, 3, 3, 3], [3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11]]
RB_CODE = [[1, 0], [1, 1, 0], [3, 2, 1, 0], [3, 2, 1, 1, 0], [3, 2, 3, 2, 1, 0],
           [3, 0, 1, 3, 2, 5, 4], [7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1]]
# Table 9-4, inter coded_block_pattern of each codeNum
INTER_CBP_BY_CODE_NUM = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35,
                      37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28,
                      23, 27, 29, 30, 22, 25, 38, 41]


def code(length, value):
    return f"{{5'd{length}, 16'd{value}}}"


def main():
    lines = ["// CAVLC code tables, written by rtl/gen/pv_syn_tables.py",
             "",
             "// Every table is a case inside statement, which Yosys builds as logic. A",
             "// plain case of constants would be inferred as a ROM, and the coeff_token",
             "// table (512 entries) is over the 4,096-bit limit of the synthesis flow.",
             "package pv_syn_tables_pkg;", "",
             "  typedef struct packed {", "    logic [4:0]  len;", "    logic [15:0] code;",
             "  } vlc_t;", ""]

    lines += ["  function automatic vlc_t coeff_token(input logic [2:0] table_sel,",
              "                                     input logic [4:0] total,",
              "                                     input logic [1:0] ones);",
              "    logic [6:0] index;", "    vlc_t result;", "    index = {total, ones};",
              "    result = '0;", "    if (table_sel == 3'd4) begin", "      case (index) inside"]
    for i, (ln, cd) in enumerate(zip(CDC_LEN, CDC_CODE)):
        if ln:
            lines.append(f"        7'd{i}: result = {code(ln, cd)};")
    lines += ["        default: result = '0;", "      endcase", "    end else begin",
              "      case ({table_sel[1:0], index}) inside"]
    for t in range(4):
        for i, (ln, cd) in enumerate(zip(CT_LEN[t], CT_CODE[t])):
            if ln:
                lines.append(f"        {{2'd{t}, 7'd{i}}}: result = {code(ln, cd)};")
    lines += ["        default: result = '0;", "      endcase", "    end", "    return result;",
              "  endfunction", ""]

    lines += ["  function automatic vlc_t total_zeros(input logic chroma_dc,",
              "                                     input logic [3:0] total,",
              "                                     input logic [3:0] zeros);",
              "    vlc_t result;", "    result = '0;", "    if (chroma_dc) begin",
              "      case ({total[1:0], zeros[1:0]}) inside"]
    for t, (lr, cr) in enumerate(zip(CTZ_LEN, CTZ_CODE)):
        for z, (ln, cd) in enumerate(zip(lr, cr)):
            lines.append(f"        {{2'd{t + 1}, 2'd{z}}}: result = {code(ln, cd)};")
    lines += ["        default: result = '0;", "      endcase", "    end else begin",
              "      case ({total, zeros}) inside"]
    for t, (lr, cr) in enumerate(zip(TZ_LEN, TZ_CODE)):
        for z, (ln, cd) in enumerate(zip(lr, cr)):
            lines.append(f"        {{4'd{t + 1}, 4'd{z}}}: result = {code(ln, cd)};")
    lines += ["        default: result = '0;", "      endcase", "    end", "    return result;",
              "  endfunction", ""]

    lines += ["  function automatic vlc_t run_before(input logic [3:0] zeros_left,",
              "                                    input logic [3:0] run);",
              "    logic [2:0] row;", "    vlc_t result;",
              "    row = (zeros_left > 4'd6) ? 3'd6 : 3'(zeros_left - 4'd1);", "    result = '0;",
              "    case ({row, run}) inside"]
    for r, (lr, cr) in enumerate(zip(RB_LEN, RB_CODE)):
        for z, (ln, cd) in enumerate(zip(lr, cr)):
            lines.append(f"      {{3'd{r}, 4'd{z}}}: result = {code(ln, cd)};")
    lines += ["      default: result = '0;", "    endcase", "    return result;", "  endfunction",
              ""]

    lines += ["  function automatic logic [5:0] inter_cbp_code_num(input logic [5:0] cbp);",
              "    logic [5:0] result;", "    case (cbp) inside"]
    for cbp in range(48):
        lines.append(f"      6'd{cbp}: result = 6'd{INTER_CBP_BY_CODE_NUM.index(cbp)};")
    lines += ["      default: result = '0;", "    endcase", "    return result;", "  endfunction",
              "", "endpackage", ""]

    out = Path(__file__).resolve().parents[1] / "pv_syn_tables_pkg.sv"
    out.write_text("\n".join(lines))
    print(f"wrote {out}")

    # Format the package the same way as the hand-written RTL
    formatter = shutil.which("verible-verilog-format")
    if formatter:
        subprocess.run([formatter, "--inplace", str(out)], check=True)
        print(f"formatted {out}")


if __name__ == "__main__":
    main()
