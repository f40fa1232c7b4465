from regmap import COMMIT_REFUSED, RULES


class ConfigFile:
    def __init__(self, regs):
        self.regs = regs
        self.lines = []

    def write(self, offset, value):
        self.lines.append(f"W {offset:03x} {value & 0xFFFFFFFF:08x}")

    def write_reg(self, reg, **fields):
        self.write(self.regs.offset(reg), self.regs.pack(reg, **fields))

    def write_error(self, offset, value):
        self.lines.append(f"E {offset:03x} {value & 0xFFFFFFFF:08x}")

    def expect(self, offset, value, mask=0xFFFFFFFF):
        self.lines.append(f"R {offset:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    def table(self, table_id, bank, words, refused=False):
        op = "X" if refused else "T"
        for index, word in enumerate(words):
            self.lines.append(f"{op} {table_id} {bank} {index} {word & 0xFFFFFFFF:08x}")

    def commit(self, result, rule="none"):
        self.lines.append(f"C {result:x} {RULES[rule]:x}")

    def refused(self, rule):
        self.commit(COMMIT_REFUSED, rule)

    def memory(self, addr, data):
        """Backdoor bytes into the memory model, 16-byte aligned words."""
        assert addr % 16 == 0
        padded = bytes(data) + bytes(-len(data) % 16)
        for i in range(0, len(padded), 16):
            word = int.from_bytes(padded[i:i + 16], "little")
            self.lines.append(f"M {addr + i:010x} {word:032x}")

    def output_region(self, desc, addr, size):
        self.lines.append(f"O {desc} {addr:010x} {size}")

    def descriptor_region(self, desc, addr, size):
        self.lines.append(f"P {desc} {addr:010x} {size}")

    def ring(self, addr, log2_frames):
        self.lines.append(f"G {addr:010x} {log2_frames}")

    def save(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines) + "\n")
