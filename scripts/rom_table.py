"""Shared text and file handling of the generated table ROMs"""

import argparse


def check_requested(description):
    """Parse a generator's command line, and return True when it asks for --check."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--check", action="store_true", help="compare with the files on disk instead of writing")
    return parser.parse_args().check


def rom_end(signal, enable, label_width):
    """Return the lines from the default case to endmodule of a ROM that registers table_<signal>."""
    return [
        f"      {'default:':<{label_width}} table_{signal} = '0;",
        "    endcase",
        "  end",
        "",
        f"  // Register the {signal}",
        "  always_ff @(posedge clk) begin",
        f"    if ({enable}) begin",
        f"      out_{signal} <= table_{signal};",
        "    end",
        "  end",
        "",
        "endmodule",
        "",
    ]


def write_or_check(path, text, check, root, entries):
    """Write a ROM, or with check compare it with the file on disk, and return True when it is out of date."""
    relative = path.relative_to(root)
    if not check:
        path.write_text(text)
        print(f"wrote {relative} ({entries} entries)")
        return False
    current = path.read_text() if path.exists() else None
    if current != text:
        print(f"{relative}: out of date")
        return True
    print(f"{relative}: up to date")
    return False
