import pyuvm

from tb.config import REG_CC, REG_CSTS, SECTORS_PER_WORDLINE, ST_SUCCESS
from tb.logs import LID_SMART, LogAgent
from test_fail_paths import cycles
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
DATA_HOLD = 40_000       # the held word line's data arrives long after CC.EN is cleared
SHUTDOWN_SETTLE = 2_000


@pyuvm.test()
class DisableDuringShutdownDrain(RecordTest):
    """CC.EN cleared while a normal shutdown still waits for its fetched commands: nothing is padded.

    A write whose second word line waits for its host data keeps the
    shutdown from finishing its commands, so the clear always comes before
    the padding could start. The chunk table must stay exact, every chunk
    left open must take the next write at its WP, and the clear counts as
    an unsafe shutdown.
    """

    # The SMART log it reads starts from zero, so the controller of an
    # earlier test is not taken over.
    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        agent = LogAgent(env)
        await env.start(pairs=2)
        written = {(0, 0, 30): 1, (1 % build.channels, 1 % build.dies, 31): 2, (2 % build.channels, 0, 32): 4}
        held_target = (3 % build.channels, 2 % build.dies, 33)

        # OPEN CHUNKS
        commands = [await env.write(env.lbas(*target, 0, count * WL), env.payload(count * WL), wait=False)
                    for target, count in written.items()]
        await host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)

        # WRITES AND READS IN FLIGHT, ONE WORD LINE HELD ON ITS DATA
        held = await env.write(env.lbas(*held_target, 0, 2 * WL), env.payload(2 * WL, "held"), ring=False,
                               wait=False)
        self.hold_data(held, [WL], DATA_HOLD)
        pending = [held]
        pending += [await env.write(env.lbas(*target, count * WL, WL), env.payload(WL, "late"), sqid=2, ring=False,
                                    wait=False) for target, count in written.items()]
        pending += [await env.read(env.lbas(*target, 0, count * WL), ring=False, wait=False)
                    for target, count in written.items()]
        fetches = len(host.fetch_log)
        await host.ring(1)
        await host.ring(2)
        while sum(count for _, sqid, _, count, _ in host.fetch_log[fetches:] if sqid) < len(pending):
            await cycles(20)
        for command in pending:
            env.model.allow_abort(command.expect)

        # CC.SHN, THEN CC.EN CLEARED WHILE THE HELD WRITE IS STILL OPEN
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))
        await cycles(SHUTDOWN_SETTLE)
        status = await env.regs.read(REG_CSTS)
        if status >> 2 & 3 != 1:
            env.fail(f"CSTS 0x{status:x} while a fetched write waits for its data, expected SHST 01")
        if held.done.is_set():
            env.fail(f"test setup: {held} completed before CC.EN was cleared")
        await host.disable()
        for command in pending:
            if command.completion is None:
                env.fail(f"{command} has no completion after CSTS.RDY fell")
        await env.wait_nand_idle(quiet=5_000)
        env.host_axi.clear_delays()
        env.host_axi.reorder = False
        paddings = env.scoreboard.media_programs.paddings
        if paddings:
            env.fail(f"padding programs after CC.EN was cleared in the drain of a normal shutdown: {paddings[:4]}")

        # THE CHUNK TABLE AFTER THE NEXT ENABLE
        await env.bring_up(pairs=2, scan=False)
        targets = list(written) + [held_target]
        await env.check_chunks([env.index(*target) for target in targets])
        for target in targets:
            chunk = env.model.chunk(env.index(*target))
            if chunk.wp:
                command = await env.read(env.lbas(*target, 0, chunk.wp))
                self.expect(command, ST_SUCCESS, 0)
            command = await env.write(env.lbas(*target, chunk.wp, WL), env.payload(WL, "after"))
            self.expect(command, ST_SUCCESS, 0)
        await env.check_chunks([env.index(*target) for target in targets])
        await agent.check_log(LID_SMART, 0, 192)
        await env.finish()
