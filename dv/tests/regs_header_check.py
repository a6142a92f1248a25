"""Harness shared by the register header checks of both blocks."""

import re
import subprocess
import sys


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def package_names(text, name_pattern, enums):
    """Package constants and enum items that the header carries under the same name."""
    names = []
    for match in re.finditer(r"localparam\b[^;=]*?\b(\w+)\s*=", text):
        if name_pattern.match(match.group(1)):
            names.append(match.group(1))
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", text):
        if match.group(2) in enums:
            names += re.findall(r"(\w+)\s*=", match.group(1))
    return names


def c_source(script, header, prefix, pkg_names, doc_expect):
    """C side of the check: the header's values, compared over DPI.

    Every package name must be checked exactly once from the simulator, and
    every document value is compared in C at the end.
    """
    lines = [
        f"/* Written by {script} */",
        "#include <stdio.h>",
        "#include <string.h>",
        f'#include "{header.name}"',
        "",
        "struct entry {",
        "  const char *name;",
        "  unsigned long long value;",
        "  unsigned long long expect;",
        "  int seen;",
        "};",
        "",
        "static struct entry pkg_entries[] = {",
    ]
    for name in pkg_names:
        lines.append(f'  {{"{prefix}{name}", (unsigned long long)({prefix}{name}), 0ull, 0}},')
    lines += ["};", "", "static const struct entry doc_entries[] = {"]
    for name, value in doc_expect.items():
        lines.append(f'  {{"{prefix}{name}", (unsigned long long)({prefix}{name}), {value}ull, 0}},')
    lines += [
        "};",
        "",
        "#define COUNT(a) (sizeof(a) / sizeof((a)[0]))",
        "",
        "/* The simulator builds this file as C++, so keep C linkage for DPI */",
        "#ifdef __cplusplus",
        'extern "C" {',
        "#endif",
        "",
        "int hdr_check(const char *name, unsigned long long value) {",
        "  size_t i;",
        "  for (i = 0; i < COUNT(pkg_entries); i++) {",
        "    if (strcmp(pkg_entries[i].name, name) == 0) {",
        "      pkg_entries[i].seen++;",
        "      if (pkg_entries[i].value != value) {",
        '        printf("MISMATCH %s: header 0x%llx, package 0x%llx\\n", name,',
        "               pkg_entries[i].value, value);",
        "        return 1;",
        "      }",
        "      return 0;",
        "    }",
        "  }",
        '  printf("MISSING %s\\n", name);',
        "  return 1;",
        "}",
        "",
        "int hdr_finish(void) {",
        "  int failures = 0;",
        "  size_t i;",
        "  for (i = 0; i < COUNT(pkg_entries); i++) {",
        "    if (pkg_entries[i].seen != 1) {",
        '      printf("UNCHECKED %s\\n", pkg_entries[i].name);',
        "      failures++;",
        "    }",
        "  }",
        "  for (i = 0; i < COUNT(doc_entries); i++) {",
        "    if (doc_entries[i].value != doc_entries[i].expect) {",
        '      printf("MISMATCH %s: header 0x%llx, interface document 0x%llx\\n",',
        "             doc_entries[i].name, doc_entries[i].value, doc_entries[i].expect);",
        "      failures++;",
        "    }",
        "  }",
        '  printf("%u package and %u document values compared\\n",',
        "         (unsigned)COUNT(pkg_entries), (unsigned)COUNT(doc_entries));",
        "  return failures;",
        "}",
        "",
        "#ifdef __cplusplus",
        "}",
        "#endif",
    ]
    return "\n".join(lines) + "\n"


def sv_source(script, top, checks, declarations=()):
    """SystemVerilog side: one hdr_check call per package value, then the verdict."""
    lines = [
        f"// Written by {script}",
        f"module {top};",
        '  import "DPI-C" function int hdr_check(input string name, input longint unsigned value);',
        '  import "DPI-C" function int hdr_finish();',
        "",
        *declarations,
        "  int failures = 0;",
        "",
        "  initial begin",
        *checks,
        "    failures += hdr_finish();",
        "    if (failures != 0) begin",
        '      $display("FAIL: %0d header values differ", failures);',
        "      $fatal(1);",
        "    end",
        '    $display("PASS: the register header matches the package and the interface document");',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def run(command, show_failure=True):
    result = subprocess.run(command, text=True, capture_output=True)
    if result.returncode != 0 and show_failure:
        print(result.stdout + result.stderr)
    return result


def build(out, header, package, top):
    """Compile the header as strict C99, then build the check; returns the binary."""
    c_file = out / f"{top}.c"
    strict = run(["gcc", "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                  "-I", str(header.parent), str(c_file)])
    if strict.returncode != 0:
        fail("the header does not compile as C99")

    result = run(["verilator", "--binary", "-Wno-fatal", "--top-module", top,
                  "-CFLAGS", f"-I{header.parent}", "-Mdir", str(out / "obj"), "-o", "check",
                  "-j", "2", str(package.resolve()), str(out / f"{top}.sv"), str(c_file)])
    if result.returncode != 0:
        fail("the check did not build")
    return out / "obj" / "check"
