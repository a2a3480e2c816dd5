import bbk_model as bm
from run import PORTS
from tests_teardown_many import FLOOD_BASE, FLOOD_DELAY, FLOOD_TAG, UNIT, ManyTeardowns, rotation_layout

MOVES = 4  # ranges that each job takes over after its first, so each slot has MOVES + 1 owners waiting
REPLAY_JOBS = 8
REPLAYS_PER_JOB = bm.REPLY_POOL // REPLAY_JOBS


def test_teardown_ports_full(stim):
    """Every egress port is held from reset and its 16 start places are taken by the flood job's
    first rounds. Job t sends on port t mod PORTS only. Each job completes a round in each slot
    of its range, moves to one slot of its own and, once the range is released, to the range of
    the job before it, and completes a round in each slot there, MOVES times. Every slot then
    has frames of MOVES + 1 owners waiting, each job's on its own port. The top REPLAY_JOBS
    tags also have replays of their last rounds waiting on the same port, enough to fill the
    reply pool. Every job is torn down back to back, largest backlog first, while the
    flood job completes a round a cycle for port 0."""
    label = "teardowns with every port full"
    held = list(range(PORTS))
    many = ManyTeardowns(stim, label, held)
    count, size = rotation_layout(FLOOD_TAG, FLOOD_BASE)
    many.fill()

    # first ranges
    tags = list(range(count))
    for tag in tags:
        many.create(tag, tag * size, size, tag % PORTS, timeout=1)
    many.rounds([(tag, range(size)) for tag in tags])

    # Each job waits two units after every range change, because a MODIFY of the range is
    # refused while the slots that the last one released are pending.
    epoch = 1
    for move in range(1, MOVES + 1):
        for tag in tags:
            many.modify(tag, base=count * size + tag, range=1, epoch=epoch + 1)
        stim.delay(2 * UNIT + 500)
        for tag in tags:
            many.modify(tag, base=(tag - move) % count * size, range=size, epoch=epoch + 2)
        first = 100 * move
        many.rounds([(tag, range(first, first + size)) for tag in tags])
        epoch += 2
        if move < MOVES:
            stim.delay(2 * UNIT + 500)

    # replays of the last rounds
    replayed = tags[-REPLAY_JOBS:]
    last = 100 * MOVES
    requests = [(many.askers[tag % PORTS], tag, last + index % size, epoch) for tag in replayed
                for index in range(REPLAYS_PER_JOB)]
    many.ask(requests)
    for tag in tags:
        many.expected[tag] = size * (MOVES + 1) + (REPLAYS_PER_JOB if tag in replayed else 0)

    waiting = size * (MOVES + 1)
    total = sum(many.expected.values())
    per_port = [sum(many.expected[tag] for tag in tags if tag % PORTS == port) for port in held]
    many.stimulus = (f"all {PORTS} egress ports held, {count} jobs of {size} slots each, job t sending on port "
                     f"t mod {PORTS} alone, each with {waiting} results waiting there, one for each slot of its own "
                     f"first range and of {MOVES} ranges of the jobs before it, jobs {replayed[0]} to {replayed[-1]} "
                     f"also with {REPLAYS_PER_JOB} replays each waiting on the same port, {total} frames in all "
                     f"({per_port} by port), the flood job completing a COUNT 1 round a cycle for port 0 from every "
                     f"ingress port, the TEARDOWNs back to back, largest backlog first, from {FLOOD_DELAY} cycles "
                     "into that traffic")
    print(f"{label}: {total} frames of the torn jobs wait, by port {per_port}")

    # Ties go from the highest tag down, because teardowns waiting in the block were seen to be
    # taken lowest tag first.
    order = sorted(many.expected, key=lambda tag: (many.expected[tag], tag), reverse=True)
    many.flood()
    many.teardown(order)
    many.recreate(0, count * (size + 1))
    many.finish()


TESTS = {
    "teardown_ports_full": test_teardown_ports_full,
}
