#!/usr/bin/env python3

import argparse
import re
import sys

CS_WORDS = 2048

OPCODES = {
    "nop": 0x00, "add": 0x01, "sub": 0x02, "and": 0x03, "or": 0x04, "xor": 0x05,
    "sll": 0x06, "srl": 0x07, "sra": 0x08, "slt": 0x09, "sltu": 0x0A, "min": 0x0B,
    "max": 0x0C, "abs": 0x0D, "addi": 0x10, "andi": 0x11, "ori": 0x12, "xori": 0x13,
    "lui": 0x14, "slli": 0x15, "srli": 0x16, "srai": 0x17, "slti": 0x18, "extu": 0x19,
    "exts": 0x19, "ld": 0x20, "st": 0x21, "ldc": 0x22, "stc": 0x23, "drd": 0x24,
    "mfs": 0x25, "mts": 0x26, "mul": 0x28, "mac": 0x29, "msu": 0x2A, "mfp": 0x2B,
    "vec": 0x2C, "rot": 0x2D, "div": 0x2E, "cmd": 0x30, "nco": 0x31, "job": 0x32,
    "soft": 0x33, "rec": 0x34, "jal": 0x35, "jr": 0x36, "end": 0x37, "beq": 0x38,
    "bne": 0x39, "blt": 0x3A, "bge": 0x3B, "jmp": 0x3C, "ba": 0x3D, "bna": 0x3E,
}

SPECIAL = {
    "channel": 0, "effblock": 1, "epoch": 2, "cx": 3, "cy": 4, "cz": 5, "aux": 6,
    "cycles": 7, "job0": 8, "job1": 9, "job2": 10, "job3": 11, "job4": 12, "job5": 13,
    "mode": 14, "flags": 15,
}

NAMED = {
    "write": 0, "enable": 1, "disable": 2, "park": 3, "init": 4, "slew": 5, "start": 6,
    "nco": 7, "cl_phase": 8, "read": 9, "overlay": 10,
    "prompt": 0, "data_power": 1, "pilot_power": 2,
}

NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_]*$")


class AsmError(Exception):
    pass


def parse_number(text):
    text = text.strip().lower()
    try:
        if text.startswith("0x"):
            return int(text[2:], 16)
        if text.startswith("0b"):
            return int(text[2:], 2)
        if text.isdigit():
            return int(text, 10)
    except ValueError:
        pass
    return None


def evaluate(text, symbols, named=False):
    text = text.strip()
    if not text:
        raise AsmError("missing expression")
    terms = re.findall(r"([+-]?)\s*([^+\-\s]+)\s*", text)
    if "".join(sign + term for sign, term in terms) != re.sub(r"\s+", "", text):
        raise AsmError(f"bad expression '{text}'")
    total = 0
    for sign, term in terms:
        value = parse_number(term)
        if value is None:
            key = term.lower()
            if named and key in NAMED:
                value = NAMED[key]
            elif term in symbols:
                value = symbols[term]
            else:
                raise AsmError(f"unknown name '{term}'")
        total = total - value if sign == "-" else total + value
    return total


def check(value, low, high, what):
    if not low <= value <= high:
        raise AsmError(f"{what} {value} outside {low} to {high}")
    return value


def register(text):
    match = re.fullmatch(r"[rR](\d+)", text.strip())
    if not match or int(match.group(1)) > 31:
        raise AsmError(f"bad register '{text.strip()}'")
    return int(match.group(1))


def special(text, symbols):
    key = text.strip().lower()
    if key in SPECIAL:
        return SPECIAL[key]
    return check(evaluate(text, symbols), 0, 31, "special register")


def memory(text, symbols):
    match = re.fullmatch(r"\[\s*(.*?)\s*\]", text.strip())
    if not match:
        raise AsmError(f"bad memory operand '{text.strip()}'")
    inner = match.group(1)
    base = re.match(r"([rR]\d+)\s*(.*)$", inner)
    if base:
        rest = base.group(2).strip()
        offset = evaluate(rest, symbols) if rest else 0
        if rest and rest[0] not in "+-":
            raise AsmError(f"bad memory operand '{text.strip()}'")
        return register(base.group(1)), check(offset, -2047, 2047, "offset") & 0x7FF
    return 0, check(evaluate(inner, symbols), 0, 2047, "address")


def split_operands(text):
    operands, depth, current = [], 0, ""
    for char in text:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        if char == "," and depth == 0:
            operands.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        operands.append(current.strip())
    return operands


def encode(mnemonic, operands, symbols):
    op = OPCODES[mnemonic]
    rd = rs = rt = imm = 0

    def need(count):
        if len(operands) != count:
            raise AsmError(f"{mnemonic} takes {count} operands")

    def target(text):
        return check(evaluate(text, symbols), 0, CS_WORDS - 1, "target")

    if mnemonic in ("nop", "job", "end"):
        need(0)
    elif mnemonic in ("add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu",
                      "min", "max"):
        need(3)
        rd, rs, rt = (register(x) for x in operands)
    elif mnemonic == "abs":
        need(2)
        rd, rs = register(operands[0]), register(operands[1])
    elif mnemonic in ("addi", "slti", "andi", "ori", "xori"):
        need(3)
        rd, rs = register(operands[0]), register(operands[1])
        value = evaluate(operands[2], symbols)
        if mnemonic in ("addi", "slti"):
            imm = check(value, -32768, 32767, "immediate") & 0xFFFF
        else:
            imm = check(value, 0, 65535, "immediate")
    elif mnemonic == "lui":
        need(2)
        rd = register(operands[0])
        imm = check(evaluate(operands[1], symbols), 0, 65535, "immediate")
    elif mnemonic in ("slli", "srli", "srai"):
        need(3)
        rd, rs = register(operands[0]), register(operands[1])
        imm = check(evaluate(operands[2], symbols), 0, 31, "shift")
    elif mnemonic in ("extu", "exts"):
        need(5)
        rd, rs, rt = (register(x) for x in operands[:3])
        position = check(evaluate(operands[3], symbols), 0, 31, "position")
        length = check(evaluate(operands[4], symbols), 1, 32, "length")
        imm = position | (length % 32) << 5 | (mnemonic == "exts") << 10
    elif mnemonic in ("ld", "st"):
        need(2)
        value = register(operands[0])
        rs, imm = memory(operands[1], symbols)
        if mnemonic == "ld":
            rd = value
        else:
            rt = value
    elif mnemonic in ("ldc", "stc", "drd"):
        need(2)
        value = register(operands[0])
        imm = check(evaluate(operands[1], symbols), 0, 15, "word")
        if mnemonic == "stc":
            rt = value
        else:
            rd = value
    elif mnemonic == "mfs":
        need(2)
        rd, imm = register(operands[0]), special(operands[1], symbols)
    elif mnemonic == "mts":
        need(2)
        imm, rs = special(operands[0], symbols), register(operands[1])
    elif mnemonic in ("mul", "mac", "msu", "vec", "rot", "div", "nco", "rec"):
        need(2)
        rs, rt = register(operands[0]), register(operands[1])
    elif mnemonic == "mfp":
        need(2)
        rd = register(operands[0])
        imm = check(evaluate(operands[1], symbols), 0, 63, "shift")
    elif mnemonic == "cmd":
        need(4)
        command = check(evaluate(operands[0], symbols, named=True), 0, 15, "command")
        lane = check(evaluate(operands[1], symbols), 0, 63, "lane")
        rs, rt = register(operands[2]), register(operands[3])
        imm = command | lane << 4
    elif mnemonic == "soft":
        need(2)
        rs = register(operands[0])
        imm = check(evaluate(operands[1], symbols, named=True), 0, 3, "kind")
    elif mnemonic == "jal":
        need(2)
        rd, imm = register(operands[0]), target(operands[1])
    elif mnemonic == "jr":
        need(1)
        rs = register(operands[0])
    elif mnemonic in ("beq", "bne", "blt", "bge"):
        need(3)
        rs, rt = register(operands[0]), register(operands[1])
        imm = target(operands[2])
    elif mnemonic in ("jmp", "ba", "bna"):
        need(1)
        imm = target(operands[0])
    return op << 26 | rd << 21 | rs << 16 | (rt << 11 | imm) & 0xFFFF


def assemble(lines, source):
    # First pass: addresses of labels and the statements to encode.
    symbols, statements, address = {}, [], 0
    for number, line in enumerate(lines, 1):
        where = f"{source}:{number}"
        text = re.split(r"[;#]", line, maxsplit=1)[0].strip()
        try:
            while True:
                match = re.match(r"([A-Za-z_][A-Za-z0-9_]*)\s*:(.*)$", text)
                if not match:
                    break
                label, text = match.group(1), match.group(2).strip()
                if label in symbols:
                    raise AsmError(f"duplicate name '{label}'")
                symbols[label] = address
            if not text:
                continue
            parts = text.split(None, 1)
            mnemonic = parts[0].lower()
            rest = parts[1] if len(parts) > 1 else ""
            if mnemonic == ".equ":
                name, _, expression = rest.partition(",")
                name = name.strip()
                if not NAME.match(name) or name in symbols:
                    raise AsmError(f"bad or duplicate name '{name}'")
                symbols[name] = evaluate(expression, symbols)
            elif mnemonic == ".org":
                new_address = evaluate(rest, symbols)
                if new_address < address:
                    raise AsmError(f".org {new_address} is below the current address {address}")
                address = new_address
            elif mnemonic == ".word" or mnemonic in OPCODES:
                statements.append((where, address, mnemonic, rest))
                address += 1
            else:
                raise AsmError(f"unknown mnemonic '{parts[0]}'")
            if address > CS_WORDS:
                raise AsmError("program exceeds the control store")
        except AsmError as error:
            raise AsmError(f"{where}: {error}") from None

    # Second pass: encode with every name known.
    image = [0] * address
    for where, at, mnemonic, rest in statements:
        try:
            if mnemonic == ".word":
                image[at] = evaluate(rest, symbols) & 0xFFFFFFFF
            else:
                image[at] = encode(mnemonic, split_operands(rest), symbols)
        except AsmError as error:
            raise AsmError(f"{where}: {error}") from None
    return image


def main():
    parser = argparse.ArgumentParser(
        description="Assemble a loop program into its control-store image.")
    parser.add_argument("source")
    parser.add_argument("-o", "--output", help="image file, standard output if omitted")
    args = parser.parse_args()
    with open(args.source, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    try:
        image = assemble(lines, args.source)
    except AsmError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    text = "".join(f"{word:08x}\n" for word in image)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
