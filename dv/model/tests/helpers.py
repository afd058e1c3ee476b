"""Direct register access to the model for its self-tests."""

from cqmodel import CqModel, Params, SlaEntry
from cqmodel import regs


class Bench:
    """Drives the model the way a testbench would, one cycle per access."""

    def __init__(self, params=None):
        self.model = CqModel(params or Params(0, 2, 64, 16))
        self.model.finish_init()
        self.cycle = 100

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, address, data, strobe=0xF):
        return self.model.axi_write(address, data, strobe, self.tick())

    def read(self, address):
        return self.model.axi_read(address, self.tick())[1]

    def command(self, table, operation, port, index=0):
        self.write(regs.TBL_CMD, regs.table_command(table, operation, port, index))
        return self.model.tbl_result

    def shadow(self, port, index, entry):
        value = entry.pack()
        for word in range(4):
            self.write(regs.TBL_DATA[word], (value >> (32 * word)) & 0xFFFFFFFF)
        return self.command(regs.TABLE_SHADOW, regs.OP_WRITE, port, index)

    def onu(self, port, onu, profile=0, ploam=0):
        self.write(regs.TBL_DATA[0], profile | ploam << 2)
        return self.command(regs.TABLE_ONU, regs.OP_WRITE, port, onu)

    def commit(self, ports):
        self.write(regs.COMMIT, ports)
        self.tick(self.model.params.check_cycles + 2)

    def port(self, port, offset, value):
        return self.write(regs.port_register(port, offset), value)

    def sync(self, port, previous_streaming=False):
        return self.model.sync(port, self.tick(10), previous_streaming)


def fixed_entry(alloc_id, onu, size, interval=1, assured=0, maximum=0, reporting=0):
    return SlaEntry(maximum=maximum, assured=assured, fixed_size=size, fixed_interval=interval - 1,
                    reporting=reporting, onu=onu, alloc_id=alloc_id, active=1)
